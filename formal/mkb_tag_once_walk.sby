# Stale abort walk after a one-cycle originator link-down, replayed in
# completer-abort mode with the completion lanes idle. The tracker hands a tag
# dropped at the queue head to a new read while the abort walker still has the
# old read's chain queued, and the walker cancels that new read. The walker
# reaches the reissued tag in step 39 and the next read gets the tag in step
# 45, so depth 48 checks the whole case. The run fails once_owed on the
# current tracker and is expected to fail until the walker drops its queue at
# an originator link-down.

[options]
mode bmc
depth 48
expect fail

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
