# The once properties over the longest tag life, with the completion lanes
# idle, a timeout of one tick and emitter stalls of at most two cycles. The
# first tag is handed out in step 4 and its next allocation can come 63 cycles
# later, so depth 69 covers that whole life when the environment never waits.

[options]
mode bmc
depth 69

[engines]
abc bmc3

[script]
read_slang -D MKB_PROVE_ONCE -D MKB_LANES_IDLE -I. mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram_plain.v mkb_tag_ram_swap.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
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
