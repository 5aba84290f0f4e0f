# run from a folder that holds the tree as gold and a copy with row 24
# applied as gate (scripts/mutants.py run --row 24 sets this up)

# chd_wb_tiles is the top because prep_slot and prep_is_load leave
# chd_wb_blocks and differ there as well, and chd_wb_tiles reads them only
# together with prep_fire
[gold]
read_slang -D SYNTHESIS --top chd_wb_tiles -F gold/rtl/chd_be.f
prep -top chd_wb_tiles
memory_map
flatten

[gate]
read_slang -D SYNTHESIS --top chd_wb_tiles -F gate/rtl/chd_be.f
prep -top chd_wb_tiles
memory_map
flatten

# the picked block and what it selects differ while no block is picked, so
# they stay unmatched, together with prep_fire and prepared_now, and each
# partition that reads them derives them from prep_want in both designs
[match chd_wb_tiles]
gold-nomatch /^(u_blocks\.)?prep_(sb|slot|is_load|info|go|fire)$/,prepared_now
gate-nomatch /^(u_blocks\.)?prep_(sb|slot|is_load|info|go|fire)$/,prepared_now

[collect chd_wb_tiles]
join *

# each partition closes at an induction of length 1, which is a full proof,
# and depth only caps the length tried
[strategy sat]
use sat
depth 5
