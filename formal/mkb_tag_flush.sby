[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS -D MKB_PROVE_ANSWER -I. mkb_secded_enc.v mkb_secded_dec.v mkb_ram_1r1w.v mkb_ram_1rw.v mkb_tag_search.v mkb_tag_sweep.v mkb_tag_count.v mkb_tag_entry.v mkb_tag_state.v mkb_tag_decode.v mkb_tag_cpl.v mkb_tag_ram.v mkb_tag_emit.v mkb_tag.v mkb_tag_harness.sv --top mkb_tag_harness
prep -top mkb_tag_harness
setundef -anyseq

[files]
../rtl/mkb_defs.vh
../rtl/mkb_secded_enc.v
../rtl/mkb_secded_dec.v
../rtl/mkb_ram_1r1w.v
../rtl/mkb_ram_1rw.v
../rtl/mkb_tag_search.v
../rtl/mkb_tag_sweep.v
../rtl/mkb_tag_count.v
../rtl/mkb_tag_entry.v
../rtl/mkb_tag_state.v
../rtl/mkb_tag_decode.v
../rtl/mkb_tag_cpl.v
../rtl/mkb_tag_ram.v
../rtl/mkb_tag_emit.v
../rtl/mkb_tag.v
mkb_tag_harness.sv
