# iterator order and rate at every width, by k-induction
[tasks]
prove_w2s2
prove_w8s1
prove_w8s2
prove_w16s2
prove_w32s1
prove_w64s2

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
prove_w2s2: read_slang -G WIDTH=2 -G SLOTS=2 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prove_w8s1: read_slang -G WIDTH=8 -G SLOTS=1 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prove_w8s2: read_slang -G WIDTH=8 -G SLOTS=2 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prove_w16s2: read_slang -G WIDTH=16 -G SLOTS=2 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prove_w32s1: read_slang -G WIDTH=32 -G SLOTS=1 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prove_w64s2: read_slang -G WIDTH=64 -G SLOTS=2 chd_walk_iter.v chd_walk_iter_formal.sv --top chd_walk_iter_formal
prep -top chd_walk_iter_formal

[files]
../../rtl/be/chd_walk_iter.v
chd_walk_iter_formal.sv
