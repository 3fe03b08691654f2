# The peer link-down chain rule, for every trace: every later allocation of
# a read whose chain was open at the down is cancelled, and flush_busy stays
# high until the chain has ended. Reads may have up to 8 sub-requests. The
# context RAMs are plain copies, because no proof injects RAM errors (see
# mkb_tag_ram_equiv.sby).

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D MKB_PROVE_CHAIN -D MKB_LONG_CHAINS -I. mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram_plain.v mkb_tag_ram_swap.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
prep -top mkb_tag_harness
setundef -anyseq

[files]
../rtl/mkb_defs.vh
../rtl/mkb_tag_search.v
../rtl/mkb_tag_sweep.v
../rtl/mkb_tag_count.v
../rtl/mkb_tag_entry.v
../rtl/mkb_tag_state.v
../rtl/mkb_tag_decode.v
../rtl/mkb_tag_cpl.v
mkb_tag_ram_plain.v
mkb_tag_ram_swap.v
../rtl/mkb_tag_emit.v
../rtl/mkb_tag.v
mkb_tag_harness.sv
