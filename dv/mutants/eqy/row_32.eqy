# run from a folder that holds the tree as gold and a copy with row 32
# applied as gate (scripts/mutants.py run --row 32 sets this up)

# the data RAM is left a black box in both designs, because the row does not
# touch it and its 64 by 512 array does not fit in memory as logic
[gold]
read_slang -D SYNTHESIS --top chd_mask_wcb --blackboxed-module chd_ram_1r1w -F gold/rtl/chd_fe.f
prep -top chd_mask_wcb
memory_map
flatten

[gate]
read_slang -D SYNTHESIS --top chd_mask_wcb --blackboxed-module chd_ram_1r1w -F gate/rtl/chd_fe.f
prep -top chd_mask_wcb
memory_map
flatten

# l1_match and the match pick differ after a forwarded record, and
# l1_forward masks them, so both registers stay unmatched and the partition
# that reads them holds l1_forward beside l1_match in both designs
[match chd_mask_wcb]
gold-nomatch l1_match,l1_forward,match_found,match_entry,/u_match_pick\..*/
gate-nomatch l1_match,l1_forward,match_found,match_entry,/u_match_pick\..*/

[collect chd_mask_wcb]
join *

# every partition closes at an induction of length 1 or 2, which is a full
# proof, and depth only caps the length tried
[strategy sat]
use sat
depth 5
