# A final completion decides the record of its tag against a same-cycle timeout.
# The context RAMs are plain copies, because no proof injects RAM errors (see
# mkb_tag_ram_equiv.sby) and their SECDED decode made each step about three
# times slower. Final completions in steps 10 to 17 meet the sweep visit of the
# first tag in all 8 phases, and depth 21 reaches their verdicts in step 20.

[options]
mode bmc
depth 21

[engines]
abc bmc3

[script]
read_slang -D MKB_PROVE_RACE -I. mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram_plain.v mkb_tag_ram_swap.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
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
