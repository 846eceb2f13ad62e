[tasks]
codec64
codec64_double_low
codec64_double_high
scrub
scrub_data

[options]
scrub_data: mode bmc
scrub_data: depth 10
~scrub_data: mode prove

[engines]
~scrub_data: abc pdr
scrub_data: abc bmc3

[script]
codec64: read_slang -D AMU_BUILD_SMALL -I . --top amu_ecc_codec_formal -G DATA_W=64 amu_ecc_codec_formal.sv amu_ecc_enc.v amu_ecc_dec.v
codec64: prep -flatten -top amu_ecc_codec_formal
codec64_double_low: read_slang -D AMU_BUILD_SMALL -I . --top amu_ecc_codec_formal -G DATA_W=64 -G ERRORS=2 -G FIRST_END=16 amu_ecc_codec_formal.sv amu_ecc_enc.v amu_ecc_dec.v
codec64_double_low: prep -flatten -top amu_ecc_codec_formal
codec64_double_high: read_slang -D AMU_BUILD_SMALL -I . --top amu_ecc_codec_formal -G DATA_W=64 -G ERRORS=2 -G FIRST_LOW=16 amu_ecc_codec_formal.sv amu_ecc_enc.v amu_ecc_dec.v
codec64_double_high: prep -flatten -top amu_ecc_codec_formal
scrub: read_slang -D AMU_BUILD_SMALL -I . --top amu_ecc_scrub_formal amu_ecc_scrub_formal.sv amu_ram_sp_flip.sv amu_ecc_enc.v amu_ecc_dec.v amu_ecc_ram_sp.v amu_ram_flop_read.v
scrub_data: read_slang -D AMU_BUILD_SMALL -I . --top amu_ecc_scrub_formal -G DATA=1 amu_ecc_scrub_formal.sv amu_ram_sp_flip.sv amu_ecc_enc.v amu_ecc_dec.v amu_ecc_ram_sp.v amu_ram_flop_read.v
scrub: prep -flatten -top amu_ecc_scrub_formal
scrub_data: prep -flatten -top amu_ecc_scrub_formal
scrub: setundef -undriven -anyseq
scrub_data: setundef -undriven -anyseq
scrub: memory_map
scrub_data: memory_map
scrub: opt -full
scrub_data: opt -full
scrub: techmap
scrub_data: techmap
scrub: opt -fast
scrub_data: opt -fast
scrub: setundef -anyseq
scrub_data: setundef -anyseq

[files]
amu_ecc_ref.svh
amu_ecc_codec_formal.sv
amu_ecc_scrub_formal.sv
amu_ram_sp_flip.sv
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
../../rtl/include/amu_ecc.vh
../../rtl/common/amu_ecc_enc.v
../../rtl/common/amu_ecc_dec.v
../../rtl/common/amu_ecc_ram_sp.v
../../rtl/common/amu_ram_flop_read.v
