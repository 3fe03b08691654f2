# Exactly-once completion in completer-abort mode, for every trace. The
# invariants of the reuse proof, those under MKB_ONCE_INDUCTION and those of
# the abort walker make the properties inductive. Reads may have up to 8
# sub-requests. The context RAMs are plain copies, because no proof injects
# RAM errors (see mkb_tag_ram_equiv.sby).

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D MKB_PROVE_ONCE -D MKB_ABORT_MODE -D MKB_LONG_CHAINS -D MKB_PROVE_REUSE -D MKB_REUSE_INDUCTION -D MKB_ONCE_INDUCTION -I. mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram_plain.v mkb_tag_ram_swap.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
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
