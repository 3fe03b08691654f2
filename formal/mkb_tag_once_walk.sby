# Stale abort walk after a one-cycle originator link-down, replayed in
# completer-abort mode with the completion lanes idle. A tag dropped at the
# queue head goes to a new read while the old read's chain is still queued for
# the abort walker. Before the walker cleared its queue at a down event, it
# cancelled the new read in step 39 and the next read got the tag in step 45,
# failing once_owed. Depth 48 checks the whole case.

[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D MKB_PROVE_ONCE -D MKB_ABORT_MODE -D MKB_LANES_IDLE -D MKB_LONG_CHAINS -D MKB_WALK_CASE -I. mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram_plain.v mkb_tag_ram_swap.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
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
