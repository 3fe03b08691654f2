# The plain context copy that the tracker proofs read returns every written word
# as mkb_tag_ram does, so those proofs lose only the RAM error cases, which they
# never inject. The staged copy of the completion lanes, one padded code word,
# at 4 words deep.

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS -G WIDTH=33 -G STAGED=1 mkb_secded_enc.v mkb_secded_dec.v mkb_ram_1r1w.v mkb_tag_ram.v mkb_tag_ram_plain.v mkb_tag_ram_equiv.sv --top mkb_tag_ram_equiv
prep -top mkb_tag_ram_equiv
setundef -anyseq

[files]
../rtl/mkb_secded_enc.v
../rtl/mkb_secded_dec.v
../rtl/mkb_ram_1r1w.v
../rtl/mkb_tag_ram.v
mkb_tag_ram_plain.v
mkb_tag_ram_equiv.sv
