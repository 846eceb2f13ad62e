[tasks]
list2
list3_2
list3_3
list3_4
free2_2
free2_3
free2_4
gaps2

[options]
timeout 600
mode bmc
list2: depth 31
list3_2: depth 31
list3_3: depth 31
list3_4: depth 31
free2_2: depth 24
free2_3: depth 24
free2_4: depth 24
gaps2: depth 24

[engines]
abc bmc3

[script]
list2: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=2 -G ET_FREE=3 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
list3_2: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=3 -G ET_FREE=2 -G FIRST_ROWS=2 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
list3_3: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=3 -G ET_FREE=2 -G FIRST_ROWS=3 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
list3_4: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=3 -G ET_FREE=2 -G FIRST_ROWS=4 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
free2_2: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=2 -G ET_FREE=3 -G PINNED=0 -G FIRST_ROWS=2 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
free2_3: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=2 -G ET_FREE=3 -G PINNED=0 -G FIRST_ROWS=3 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
free2_4: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=2 -G ET_FREE=3 -G PINNED=0 -G FIRST_ROWS=4 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
gaps2: read_slang -D AMU_BUILD_SMALL -I . --top amu_srt_formal -G LIST_N=2 -G ET_FREE=2 -G ROW_GAP_MAX=2 amu_srt_formal.sv amu_srt.v amu_srt_row.v amu_srt_cmp.v amu_srt_pick.v
prep -flatten -top amu_srt_formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
amu_srt_formal.sv
../../rtl/units/amu_srt.v
../../rtl/units/amu_srt_row.v
../../rtl/units/amu_srt_cmp.v
../../rtl/units/amu_srt_pick.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
