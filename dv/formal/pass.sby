# pass-buffer ownership in bin
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I . chd_skid.v chd_bin_cover.v chd_bin.v pass_formal.sv --top pass_formal
cutpoint pass_formal/w:u_bin.cover_ready pass_formal/w:u_bin.cover_quiet
prep -top pass_formal

[files]
../../rtl/include/chd_params.vh
../../rtl/include/chd_defs.vh
../../rtl/include/chd_fp.vh
../../rtl/common/chd_skid.v
../../rtl/fe/chd_bin_cover.v
../../rtl/fe/chd_bin.v
pass_formal.sv
