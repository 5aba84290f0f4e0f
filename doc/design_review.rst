Design review
=============

The plan was reviewed against the requirements before design work began,
and each finding below was shown with a concrete failing case. The
architecture was changed as the Fix column states. A second review of the
changed architecture found the cases R2-1 to R2-6. A review of the store
buffer, which releases tile-buffer blocks on copy, found R3-1 to R3-5, and a
review of preparing tiles ahead of rast found R4-1 and R4-2. A review of
blend's reorder window found no failing case, and R5-1 records the case it
worked. A review of blend's tile RAMs split by set, with their load register,
found R6-1 and worked R6-2, and a review of wb's earlier store commit and
narrower chunk reserve found R7-1 and R7-2 and worked R7-3. A review of the
path between wb and blend (loads, copies and store reads) made from the
specification alone found R8-1, R8-3 and R8-4 and worked R8-2. The same
review of blend writing a load from its port in the clock it is taken found
R8-6 to R8-8 and R8-10, worked R8-5 and lists in R8-9 the runs that the
change still needs. A review of the registered readies and the half-period
port budget at every unit boundary raised R9-1 to R9-4 and R9-5 to R9-9, of
which R9-6 to R9-8 are points that the plan must still decide. The last column gives the
state of the test or run that covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 20 7

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-01
     - A spilled block is filled from a fine region that an older pass left
       behind. Old words are merged and written back, their coarse bits are
       set, and walk yields IDs that have no record in this pass.
     - high
     - The fill merges only the words whose coarse bit for the open group is
       set.
     - Pass-buffer model. ``fe_full_screen_spill``,
       ``fe_t16_full_screen_spill`` and ``fe_core_spill``: fine region
       pre-filled with random bits, a full-screen triangle, then small
       triangles in the same group of 64 IDs.
     - model passes, tests pass
   * - DR-02
     - The hierarchical depth reject of rast reads block bounds that quads
       still at the shader will change (a late ALWAYS draw followed by a
       LESS draw), so a visible block is skipped.
     - high
     - rast widens the bounds by the depth range a primitive may write
       before any of its quads leaves. zs narrows them only while no quad of
       the block is in flight.
     - ``top_hiz_in_flight`` (late ALWAYS then LESS, early ALWAYS, LESS then
       GREATER) and ``be_front_hiz``.
     - tests pass
   * - DR-03
     - A record or state cache line of one pass hits for the same ID in the
       next pass.
     - high
     - Cache entries are tagged with the pass.
     - ``top_id_reuse``, ``top_p512_id_reuse`` and ``be_front_reuse``: two
       passes in which every ID is another triangle with another state.
     - tests pass
   * - DR-04
     - With a tile buffer set freed only after its whole tile has retired
       and been stored, two layers of opaque geometry reach about 6.4 pixels
       per clock (5.3 for RGBA16F).
     - high
     - Tile buffer sets are released block by block after each 8x8 block
       is stored.
     - ``top_rate_rgba8`` and ``top_rate_rgba16f``, two opaque layers.
     - superseded by R3-1, whose result gives the present rates
   * - DR-05
     - A render target that is not a multiple of the tile size (1920x720,
       width 1000) either fails the window check on every frame or writes
       past the surface.
     - high
     - Rasterization, loads and stores are clipped to the render-target
       rectangle, and the window check applies to the clipped range.
     - ``top_odd_1920x720`` and ``top_odd_1000x600`` with the window set
       exactly to the surface, ``be_front_1000x600``,
       ``be_front_t16_1920x720``.
     - tests pass
   * - DR-06
     - A fault at the start of a 1,536-beat RGBA16F multisample store with
       75% write acceptance keeps the block busy for over 2,100 cycles.
     - high
     - Scratch stores stop at a burst boundary on abort, resolve stores of
       finished tiles complete, loads keep few bursts outstanding. Which
       tiles complete is refined by R2-6.
     - ``wb_abort`` and ``wb_bus_error`` (abort during stores in the wb bench).
       The exact case runs in ``fault_top_store_abort_shader``,
       ``fault_top_store_abort_read`` and ``fault_top_store_abort_own``, with
       a shader tag fault, a pfetch read error or an error on the store's own
       first burst at the first scratch store of a two-pass RGBA16F frame at
       4x, 75% write acceptance, the render-target window
       set exactly around the surfaces. ``fault_top_resolve_abort`` does the
       same at the first resolve store of the last pass, and
       ``fault_top_t16_p512_store_abort`` and ``fault_top_s1_q1_store_abort``
       at reduced builds.
     - tests pass. Exact case: idle 280 to 296 cycles after the fault in
       the default and reduced builds, no write outside the window, no tile
       half-written (971 cycles for the resolve store).
   * - DR-07
     - With 16-pixel tiles and 2,048 primitives the coarse SRAM needs
       512 Kbit per buffer, not 128 Kbit, and block indexes alias.
     - high
     - Each buffer holds (2048/``TILE_SIZE``)² × ``PASS_PRIMS``/64 bits.
     - ``fe_t16_bottom_half``: ``TILE_SIZE`` 16 with triangles in the bottom
       half of a 2048x2048 target.
     - test passes
   * - DR-08
     - Context written at issue and color written at response share one
       write port per bank, so the order unit needs 3.5 writes per clock
       against 2.
     - high
     - Separate context and color arrays, each banked by tag parity, a
       response queue per bank, and rast pairs even and odd quad columns.
     - The back-end rate tests (``top_rate_rgba8``, ``top_rate_rgb565``,
       ``top_rate_rgba16f_layers4``), and the order and zs checkers'
       assertions that no bank takes two accesses of one kind in one clock,
       in every top-level test.
     - assertions hold, rate target met (R3-1)
   * - DR-09
     - After an abort in mid-draw, the next draw takes the rest of the
       aborted draw's vertices, and the restarted pass loads half-written
       scratch samples.
     - medium
     - The first draw after a restart opens a new frame. Vertex handling is
       replaced by R2-3.
     - ``fault_fe_mid_draw`` and ``fault_fe_t16_p512_mid_draw``: abort in
       mid-draw, restart with a new frame, compare with the model.
     - tests pass
   * - DR-10
     - A vertex with zero or denormal w passes every test and the divide
       returns NaN. Coordinates near the FP32 maximum overflow in the
       clipper.
     - medium
     - A primitive with a NaN or infinite value after clipping or the
       divide is dropped. The near-plane rule is replaced by R2-4.
     - Softfloat vectors (``model_fp``, ``fp_*``), ``fe_bad_w`` and
       ``clip_special`` with zero, denormal and negative w and huge
       coordinates.
     - tests pass
   * - DR-11
     - Six 22-bit coordinates, a three-word depth plane, the reciprocal
       area, the state index and the face flag need 269 bits, more than a
       256-bit record.
     - medium
     - Half-open guard band with 21-bit coordinates, a 24-bit depth and two
       FP32 gradients, and the face flag in the sign of the reciprocal
       area, 254 bits in all.
     - Every record written in the tests of the ``fe`` benches compared
       with the reference model's packing, and ``fe_guard_edges`` and
       ``clip_edges`` with vertices at -4096 and just below 4096.
     - tests pass
   * - R2-1
     - A shaded quad never returns (its response is lost or carries another
       tag). Abort waits for it and the block hangs.
     - high
     - After the shader time limit of 256 cycles from abort, each quad
       without a response is retired with no coverage. Its tag stays out of
       use until its response arrives or reset.
     - Order-list model. ``top_fault_lost_response``, ``top_fault_shader_tag``
       and ``order_abort``.
     - model passes, tests pass
   * - R2-2
     - The shader cannot find the source primitive of a quad, because
       culling and clipping shift the IDs of a pass and a clipped corner is
       a new vertex.
     - high
     - The setup record is two 256-bit beats. The second (the source
       record, never read by the block) holds the source primitive number
       and, per corner, its clip w and barycentric weights in the source
       primitive. The shader reads it by pass and primitive ID, which every
       quad carries.
     - Source records compared with the model in the front-end tests,
       clipped primitives included (``fe_geom_mix_*``), and those of every
       fan triangle in the clip bench (``clip_planes_1``, ``clip_random_*``).
     - tests pass
   * - R2-3
     - After an abort, vertices still queued for discarded draws are taken
       by the next frame.
     - medium
     - From abort until software clears the fault, clip accepts and
       discards every vertex beat. Software stops and drains the vertex
       source before it clears the fault.
     - ``fault_fe_mid_draw`` and the fault tests that restart with beats of
       further draws queued: drain, clear, restart, compare with the
       model.
     - tests pass
   * - R2-4
     - Classifying w <= 0 as outside the near plane removes geometry drawn
       with reversed depth.
     - high
     - Near is z >= 0 and far is z <= w, with a separate plane
       w >= W_MIN (2^-20) that keeps the divide finite. The clipper
       interpolates with the same distances.
     - Softfloat vectors at each plane and at W_MIN (``model_fp``,
       ``clip_special``), and the reversed-depth floor with a corner at
       w = -1 (``geom_floor``).
     - tests pass
   * - R2-5
     - The hierarchical depth reject skips blocks that must still update
       stencil, or that may pass by the depth the shader writes.
     - high
     - The reject is disabled for every draw tested late (shader discard or
       shader depth), and when stencil is enabled with a stencil-fail or
       depth-fail operation other than KEEP and a nonzero write mask.
     - ``top_stencil_behind`` (stencil-fail and depth-fail INCR_SAT draws
       behind an occluder) and ``top_shader_depth`` (a shader-depth draw
       behind an occluder, with and without discard).
     - tests pass
   * - R2-6
     - Finishing tiles that are still loading when an abort arrives takes
       the block past 2,000 cycles.
     - high
     - In a pass that loads, a tile's resolve store starts only after the
       whole tile is loaded. On abort only tiles whose store has started
       are completed, and the others are dropped unwritten.
     - ``fault_top_empty_load_abort`` and
       ``fault_top_empty_load_abort_early``, with DECERR on the scratch color
       load of the second of two tiles without primitives in the last
       pass of an RGBA16F frame at 4x, late and early in the tile's load, 75%
       write acceptance. The failing tile must stay unwritten, and no tile
       may be half-written. Also ``fault_top_t16_p512_empty_load_abort`` and
       ``fault_top_s1_q1_empty_load_abort``.
     - tests pass, idle 87 to 89 cycles after the fault on the default
       build
   * - R3-1
     - Copies that read eight samples a clock take 32 clocks a block and 512
       a tile of 293 clocks, so two opaque RGBA8 layers fall to about 4
       pixels per clock.
     - high
     - The copy reads two quads a clock from each buffer, one per parity
       bank, and its reads go ahead of blend's. A block is released when
       the last read of its copy returns, and blocks of the tile being
       copied are taken as they retire.
     - ``top_rate_rgba8``, ``top_rate_rgb565``, ``top_rate_rgba16f`` and
       ``top_rate_rgba16f_layers4``, with the per-block retire, copy,
       release and ready times printed by the rate monitor.
     - RGBA8 passes with 7.06 pixels per clock against 7 and RGB565 with
       7.04, with the store commit sent from the last resolve stage, two
       chunks kept in reserve only while a live tile has sample rows, and
       a copy reader that starts a job's first row as it arrives. Two
       RGBA16F layers reach 5.61 against their write bound of 5.6, and four
       reach 7.15.
   * - R3-2
     - A one-tile target with 3,000 triangles: the scratch loads of pass 1
       issue while pass 0's last blocks sit in the store buffer with their
       writes outstanding, and read the old scratch contents.
     - high
     - The loads of a pass start only after the previous pass is released,
       which waits for an empty store buffer and the last write response.
       Pass end and frame done wait for the same.
     - The wb bench compares every surface byte with the reference in two-
       and three-pass frames under write latency (``wb_rgba16f``,
       ``wb_backpressure``, ``wb_s1_rgb565``), and its memory model fails a
       read issued while an overlapping write is outstanding.
       ``top_multipass`` at the top level. ``store_held_responses`` and
       ``store_held_responses_rgba16f`` run the case itself at the top level
       with write responses held back, and check frame done against the
       last write response and every load against the previous pass's
       responses.
     - tests pass, frame done 6 cycles after the last write response
   * - R3-3
     - Row bursts of a 1000x600 RGBA8 target (pitch 4,000 bytes) and sample
       rows of 128 to 256 bytes cross 4 KB boundaries.
     - high
     - Every row that would cross a 4 KB boundary leaves as two bursts.
     - The wb bench checks every store burst of each tile against the
       specification's list, split rows included (figure ``split_bursts``),
       with random pitches and bases, and the memory models fail any burst
       across 4 KB. ``top_odd_1000x600``. ``store_boundary_rgba8`` and
       ``store_boundary_rgba16f`` (``make test-full``) store and load
       1000x600 targets whose pitch and bases put rows across 4 KB, under a
       burst monitor that checks every split (``store_monitor_4k`` checks
       the monitor).
     - tests pass. ``wb_rgba16f`` splits 166 rows, ``store_boundary_rgba8``
       15,050 and ``store_boundary_rgba16f`` 20,646.
   * - R3-4
     - A shaded quad whose response never comes holds the started tile's
       block, and the abort never ends.
     - high
     - Already specified: 256 cycles into the abort, quads without a
       response retire with no coverage.
     - ``top_fault_lost_response``, ``fault_top_resolve_abort`` and
       ``store_abort_lost``, in which a response with a wrong tag takes the
       place of an outstanding quad of the started tile in the last pass.
     - tests pass, idle 971 (``fault_top_resolve_abort``) and 1,277
       (``store_abort_lost``) cycles after the fault, started tile whole
   * - R3-5
     - At ``TILE_SIZE`` 16, 4x RGBA16F in a two-pass frame, a sample block
       is 2 KB of color and 1 KB of depth/stencil, more than two resolved
       block rows, and sample bursts that wait for the whole block never
       leave.
     - high
     - The store buffer is 4 KB in every build, and each sample row leaves
       as soon as it is written.
     - ``wb_t16_q1_rgba16f`` (two- and three-pass RGBA16F frames with depth
       store at ``TILE_SIZE`` 16, 4x), ``top_t16_multipass`` and
       ``store_t16_two_pass``.
     - tests pass
   * - R4-1
     - A one-tile target with 3,000 triangles. walk opens the tile of pass 1
       on the other set while pass 0 still renders it, its blocks are
       released, and wb starts the scratch loads at once. No burst of that
       tile is in the store buffer yet, so the loads read the samples of
       the previous frame. With an odd tile count the same position falls
       in the other set in every pass.
     - high, data corruption
     - The loads of a pass start only once the previous pass is released,
       which waits for every copy, an empty store buffer and the last write
       response.
     - ``store_prep_loads_one_tile`` (the R3-2 frame) and
       ``store_prep_loads_odd`` (a two-pass RGBA16F frame of three tiles),
       with the scratch surfaces filled with random samples beforehand and
       write responses held back in spans of 200 to 1,500 cycles. Every
       surface is compared with the model, and every load is checked
       against the write responses of the pass before it. The
       ``store_prep_*`` and ``store_t16_prep_*`` tests repeat such frames,
       of two and three passes with their scratch surfaces filled
       beforehand, under faults, late packets and resets while loads are in
       flight or queued and their read data are held back, directed and
       drawn from the seed, and end with a restart that is compared with
       the model.
     - tests pass, the first load of pass 1 issued 10 and 11 cycles after
       the last write response of pass 0. ``store_prep_random_4`` (``make
       test-full``) ends its abort 1,646 cycles after the fault, inside the
       2,000-cycle bound
   * - R4-2
     - A 512x512 RGBA8 frame at 4x with 2,049 triangles, so pass 1 holds
       one small triangle and 255 empty tiles. rast passes an empty tile in
       a few clocks without waiting for a ready bit, copies run at the store
       rate while a tile's loads need 1,024 read beats, and by tile 3 a block
       is copied before its load lands. The late data then arrive in a block
       already released to a later tile.
     - high, data corruption
     - A block is copied only once it has been prepared for its own tile,
       that is cleared, or loaded with zs and blend signalling its last
       write.
     - ``store_prep_empty_tiles_512``: that frame with a read latency of
       400 cycles and the scratch surfaces filled with random samples
       beforehand, compared with the model. ``store_prep_empty_tiles`` runs
       the same case on a 256x128 target in every landing. The wb checker's
       ``a_copy_prepared`` fails a copy of a block that has not been
       prepared for its own tile, in these and every other test.
     - tests pass: ``store_prep_empty_tiles`` (31 empty tiles in pass 1)
       and ``store_prep_empty_tiles_512`` (``make test-full``, 255 empty
       tiles, 65,536 loads each checked against the write responses of
       pass 0)
   * - R5-1
     - Reviewed case, no failure. Blended 4x quads A and B at one word of
       one bank, B pushed while A's four slices are in the pipeline and two
       quads of other words behind B. The other words go first. B reads
       busy until A's last slice reaches the write stage and is offered in
       the next clock, so its read follows A's write. A store read of B's
       block finds it busy from the lane skid to B's write.
     - none
     - No change. A quad is eligible only when no older entry holds its
       word, and the bank's hazard check still covers all 15 stages.
     - ``blend_hazard``, ``blend_rate`` and ``blend_s1_hazard`` with the
       window checker's ``a_position_order``, which fails at cycle 216 of
       ``blend_hazard`` when eligibility is removed on a copy of the tree.
       ``wb_frames_1`` with the blend checker's ``a_read_idle``, which
       fails when the window entries other than the head are left out of
       the busy flags.
     - both planted faults caught on copies of the tree. ``blend_hazard``
       and ``blend_random_1`` alone miss the second one
   * - R6-1
     - A load for set 0 of bank 0 waits in the load register from clock
       T+1 while results keep going to set 0, and a blended 4x quad issues
       its first slice at T+8. If the stop after 8 waiting clocks held only
       new quads, the quad's other three slices would issue at T+9 to T+11
       and write at T+26, and the load would be written at T+27, past the
       stated bound of 24 clocks.
     - low
     - The stop holds every slice, the remaining slices of a started quad
       included, and Blend and writeback now says so. The bound stays 24
       clocks from the take and 16 clocks of stopped issue.
     - ``blend_load_beside`` and ``blend_q1_t16_load_beside``, with the bank
       checker's ``a_load_bound`` and ``a_write_progress`` and the blend
       checker's ``a_write_lands`` (24 clocks from the take to the done
       pulse) in every test that loads
     - tests passed with the load register, which has since been
       removed (R8-5 and R8-6)
   * - R6-2
     - Reviewed case, no failure. RGBA16F 4x with depth store, in the last
       pass. Tile n on set 0 has copied block B, so tile n+2 loads B. An
       abort arrives with bank 0's load register full while tile n's
       blended quads stream into set 0. The held load stops bank 0 for at
       most 16 clocks and no later load follows, because wb drops load data
       in an abort. It is written once the pipeline has drained, and its
       done pulse comes before the back end's quiet cycles end, so wb's load
       counts stay matched.
     - none
     - No change. A load and a result never meet on one word, because a
       block is prepared only after its release and rast enters it only
       once its ready bit rises.
     - ``fault_top_resolve_abort``, ``fault_top_store_abort_shader`` and
       ``store_abort_loads``
     - tests passed with the load register, which has since been
       removed (R8-5 and R8-6)
   * - R7-1
     - The commit of a sample row leaves the last resolve stage at clock C
       and the row's last beat is written at C+1, so an idle drain can take
       the burst at C+1, before that beat is in the RAM. The first read comes
       at C+3 and the data are right, but Writeback still said that a burst
       leaves once its last beat is in the RAM, and a checker written from
       that sentence fails on every such take.
     - low
     - Writeback now gives the rule as built: a burst may be taken from its
       commit, and its first beat is read two clocks after the take.
     - ``wb_s1_frames`` and ``wb_t16_q1_frames`` (one-beat bursts), with the
       drain checker's assertions that a beat is read only after its write
       and that a commit is followed by its write, in every test of wb
     - tests pass
   * - R7-2
     - RGBA16F at 4x with depth store: block row 0 reserves 16 chunks and
       leaves 16, and row 1 needs 16 and the 2 held back, so it waits, and
       so do rows 2 and 3. The plan said only that the last block row of
       such a tile can wait, which disagreed with the one open block row
       that the abort budget of Faults and abort counts.
     - low
     - Writeback now says that with depth store the fourth block row of
       RGBA8 or RGB565, and every block row after the first of RGBA16F, can
       wait for freed chunks.
     - ``wb_rgba16f`` and ``fault_top_resolve_abort``
     - tests pass
   * - R7-3
     - Reviewed case, no failure. The reserve flag falls while a depth-store
       RGBA16F tile B, cut to three quad rows in its last block row, still
       has depth rows in staging, and a color-only frame C starts right
       behind it. B holds at most 12 chunks and C can reserve at most 16,
       so 4 stay out of C's reach, and each depth row needs one.
     - none
     - No change to the design. The case holds because the flag falls only
       once B's slot is freed, after the sequencer has finished every row
       of B's blocks; had it fallen when B's last block was chosen, C's
       first block could reserve 16 against B's 16 held and leave a depth
       row of B without credit. Writeback now states when the flag falls.
     - ``wb_credit_overdraw``, ``wb_rgba16f`` and the store tests, with the
       blocks checker's ``a_sample_margin``. No test makes a depth-store
       frame of height 30 modulo 32 followed by a color-only RGBA16F frame
     - tests pass, the exact case not run
   * - R8-1
     - The middle pass of a three-pass frame loads a tile from the scratch
       surfaces and later stores the same tile to the same addresses, on
       one master whose read and write channels keep no order between them.
       Interface, Tile stores orders a load after the stores of the pass
       before, but gives no outcome for a store burst that meets an
       outstanding load of its own addresses, and the harness memory fails
       only a read issued while an overlapping write is outstanding. A
       store issued early (the R4-2 case in a middle pass, an empty tile
       copied before its load lands) would let the load return the stored
       samples, and no check at the ports would fail.
     - low, specification
     - Tile stores states that no store burst of a tile is issued before
       every load burst of that tile has returned all its data, which the
       copy rule of Tile preparation already gives inside the block. The
       harness memory fails a write issued while an overlapping read is
       outstanding.
     - The harness memory fails a write issued while a read of any of its
       bytes has data to return (``store_monitor_4k`` checks that it does).
       ``store_prep_empty_tiles_middle`` is the frame of
       ``store_prep_empty_tiles`` made three-pass, so that seven empty tiles
       of the middle pass load and store at a read latency of 400 cycles.
       ``top_middle_rate_rgba8`` (``make test-full``), whose middle pass
       loads and stores every tile, and the loading tests
       ``store_prep_loads_*``, ``store_prep_empty_tiles``,
       ``store_prep_load_read*``, ``store_prep_release_load_read`` and
       ``store_prep_store_write`` ran under the check. The rule is not yet
       stated in Tile stores
     - passed, no write over an outstanding read (``top_middle_rate_rgba8``
       below its rate target as listed)
   * - R8-2
     - Reviewed case, no failure. DECERR on the last beat of the last load
       burst of a tile without primitives in the last pass, at 16-pixel
       tiles. Nothing in the specification keeps a block whose load failed
       from counting as loaded, so its data can be written and its done
       pulses returned. The tile stays unwritten only because the abort,
       asserted at most 6 clocks after the error by Faults and abort,
       reaches the drain before the tile's first resolve burst, which waits
       for the zs done pulse (at least 3 clocks), the copy of a block row
       (about 15 clocks) and the resolve (12 clocks).
     - none
     - No change to the design. A rule that does not rest on that margin is
       wanted: a block whose load burst returned SLVERR or DECERR is never
       counted as loaded, so its tile is never copied.
     - ``fault_top_empty_load_abort`` and its reduced-build versions put the
       error late and early in the tile's load. ``fault_top_empty_load_last_beat``
       and its ``fault_top_t16_p512`` and ``fault_top_s1_q1`` versions put
       SLVERR or DECERR on the last beat of the last of the tile's load
       bursts, counted to be the last issued, and check the record, the
       abort and the tile unwritten. Their ``_pair`` versions hold wb's
       write responses from the first store burst of the last pass, which
       is answered SLVERR, and release it as the failing load beat is
       presented, and fail unless wb takes both errors in the same clock
     - the three last-beat tests and their ``_pair`` versions passed (both
       errors taken in one clock, two records held)
   * - R8-3
     - A one-tile target, whose tile takes the two sets in turn (R4-1).
       Frame A has one pass, clear color C1 and a triangle over part of
       block B, so B keeps blend's clear flags where nothing was drawn.
       Frame B has two passes and clear color C2, and its pass 1 prepares
       B by a load in the set that frame A used. A clearing tile sets the
       clear flags in zs and blend, and zs's clear port carries a load flag,
       but nothing states what clears blend's flags when a block is prepared
       for a load, and blend's ports toward wb have no table. A blend that
       keeps the flags resolves C1 where frame A drew nothing, in place of
       the loaded samples.
     - medium, specification
     - Blend and writeback gives blend's ports toward wb (copy read, load
       write, done pulse, block preparation) in a table as zs's are given,
       and states that a block prepared for a load has its clear flags
       cleared in blend as ``wb_zs_clear_load`` does in zs. With loads
       written from the port, wb's store reads take the same clear
       substitution as blend's reads, and the copy read data are valid only
       in the clock of their valid, which the table must also give.
     - ``top_clear_sets``: a one-tile target over seven frames, each with
       its own clear color, in which two-pass frames load the tile into
       each set after a frame that cleared it and drew part of block (1,1)
       or only block (0,0), compared with the model
     - ``top_clear_sets`` passed
   * - R8-4
     - The last quad of block B to retire belongs to a shader-discard draw.
       It leaves order at clock R and passes zs's late test before it
       reaches blend's lane skid. Blend and writeback lets wb copy a block
       once every quad of it has retired, and blend's busy flags hold the
       block from the lane skid on (R5-1), but no stated flag holds it while
       the quad is in zs's late test. A copy started in those clocks reads B
       without the quad's depth and color and releases B, and the quad then
       writes into a block that the next tile of the set may already have
       prepared.
     - medium, specification
     - State that a block reads busy to wb from order's retire of any of
       its quads until zs and blend have written that quad, or that the
       retire which the copy waits for is blend's write.
     - ``top_late_last``: four frames of 96x64 with depth store, in which
       the last quad due from the shader in every block is a late quad
       (shader discard, shader depth, both, and a first pass of two whose
       hidden triangles follow the late draw), answered 232 to 256 cycles
       after its request while the quads before it take 64 to 96, compared
       with the model. The wb checker has no assertion that a copy read
       follows the zs and blend writes of the block's quads
     - ``top_late_last`` passed, the assertion not written
   * - R8-5
     - Reviewed case, no failure, for loads written from the port. Bank 0
       takes the last load of a set-0 block at clock T, and wb offers the
       first load of a set-1 block at T+1 while a result for set 1 sits in
       the stage before the write at T. A single ready, computed for the set
       of the last load, would take the load at T+1 beside that result on
       the one write port of set 1. Each set has its own ready, set from the stage
       before the write, and wb picks the bit of the set it offers, so the
       load waits.
     - none
     - No change. The rule holds only while every result write passes the
       stage before the write in the clock before, with no stall or entry
       between the two, and Blend and writeback should say so.
     - Needed: loads that change set at every block while results go to
       both sets, in ``blend_load_beside`` and ``blend_q1_t16_load_beside``,
       under a bank checker assertion that no RAM takes a load and a result
       write in one clock
     - not run
   * - R8-6
     - An abort arrives while a load of bank 0 has been offered for 8
       clocks, so the bank's issue is stopped, and the started tile's quads
       wait behind the stop. wb drops load data in an abort. If it lowers
       the valid without a transfer and the stop is held until a load is
       written, as Blend and writeback now has it, bank 0 never issues
       again, the started tile is never stored and the abort never ends.
       Before the change the load sat in blend's register and was always
       written.
     - high, specification
     - State one of two rules: wb keeps an offered load until it is taken,
       abort or not, so it is written within 23 clocks and its done pulse
       precedes the quiet cycles, or the stop falls with the valid and a
       withdrawn load is never counted as taken.
     - ``fault_top_t16_p512_load_offer_abort_*``: at 16-pixel tiles, a
       wrong shader tag in the last pass of a blended two-pass frame once
       wb's load read data has been refused for each of 1 to 8 clocks in a
       row, and for 10, 14 and 18 (in the stop), each round repeated until
       data is still refused in some clock up to the abort's arrival, and
       from the first resolve store on for 3, 8 and 12. Idle within 2,000
       cycles, whole tiles and a restart with a two-pass frame after every
       round, compared with the model. The ports do not show whether blend
       or zs refused the load
     - the load-offer abort tests passed. Blend and writeback now states
       that the stop falls with the load's valid, so a load that wb
       withdraws in an abort leaves no stop behind
   * - R8-7
     - Frame f's last tile is copied from set 0 while frame f+1's first
       tile, with another clear color, has already been prepared in set 1,
       because a tile is taken once the tile two before it in its set has
       completed. The clear substitution of a read is now made once for
       blend's reads and wb's store reads. If the clear value registered at
       the read is the one last given to the bank, and not that of the
       read's set, frame f resolves frame f+1's clear color wherever it
       drew nothing.
     - medium, specification
     - Blend holds the clear value of each set with the block's
       preparation and substitutes the value of the set it reads.
     - ``top_clear_sets``: twice, in set 0 and in set 1, a frame that draws
       over part of block (1,1) with late answers is followed by a one-pass
       frame with another clear color whose first shader request comes
       before that last answer, so its tile is prepared before block (1,1)
       is copied, compared with the model
     - ``top_clear_sets`` passed
   * - R8-8
     - At 4x blend now takes a unit's destination from the sample-slice
       index, because a pixel slice is never blended and ignores its
       destination. A draw with blending off and a write mask of R alone is
       not blended but must keep G, B and A of each sample, which differ
       between the samples of an edge pixel. The tile RAM has a per-sample
       mask, and the specification does not say whether such a quad is
       written under a channel mask or reads its destination. Issued as a
       pixel slice that merges channels with a destination, it would take
       G, B and A of the wrong sample.
     - medium, specification
     - Blend and writeback states which quads read their word: every quad
       whose draw blends or whose write mask leaves out a channel, unless
       the RAM is written under a channel mask. A pixel slice is then
       never one of them.
     - ``top_write_masks``: RGBA8, RGBA16F and RGB565 at 4x, for each
       partial write mask triangles that leave edge pixels with samples of
       two colors, then a full-screen draw with blending off and that mask,
       compared with the model
     - ``top_write_masks`` passed. Blend and writeback now states that a
       quad whose draw does not blend reads no word and is written under
       the RAM's bit mask
   * - R8-9
     - The load port (input delay 522 ps of the 1.74 ns cycle) now reaches
       the write enable, address, data and mask pins of the tile RAM macros
       through the set-ready select and the write multiplexer, where the
       address came from a flip-flop before. If the multiplexer select is
       formed from the transfer (valid and ready), one port bit fans out to
       about a thousand select inputs per RAM. The change is also made for
       area, and chd_blend must drop at least 6,768 cells, from 256,767 to
       below 250,000.
     - unmeasured
     - Take the multiplexer select from the set's ready flip-flop, so that
       only the write enable depends on the valid. Time the path from the
       port to the macro pins at the slow corner and its hold at the fast
       corner.
     - ``make synth-chd_blend`` for the cell count and ``make timing`` for
       the linked path. Hold at the macro pins is seen only in a layout
     - 242,602 cells. The write multiplexer selects on the result write,
       from the bank's stage register, so only the write enable depends on
       the valid. Linked timing met, blend's worst endpoint +160.6 ps, and
       alone the load ports reach the macro write address with +609.2 ps.
       No layout of chd_blend (too large), so hold there is not shown
   * - R8-10
     - A blended 4x quad issues its first slice and reads its word at clock
       T, and a load offered since T-7 stops the bank before its second
       slice (R6-1), so the other three slices issue up to 16 clocks later.
       In between, copy reads take the bank's read port and the window may
       register the word of another quad as the read address. Blend now
       loads its read word register in every clock and its operand
       registers without enables. Unless the word of the started quad is
       held elsewhere under an enable, its last three slices blend with the
       word of a later read.
     - high until shown otherwise, specification
     - Blend and writeback states that the word a blended quad reads with
       its first slice is held for its other slices, whatever the RAM reads
       in between, or that those slices read it again.
     - ``blend_held_word`` and ``blend_q1_t16_held_word``: blended 4x
       quads of set 1 at random words of half its blocks, loads of set 1
       offered beside them one at a time, and copy reads of set 1 checked
       against the bench's words throughout, each round failing unless a
       load was offered for 8 clocks with a copy read taken during the
       wait. Every word is compared after each round. The bench cannot see
       which slice a stop falls after
     - ``blend_held_word`` and ``blend_q1_t16_held_word`` passed. Blend
       and writeback now states that the word is held for the quad's
       other slices
   * - R9-1
     - A clear cannot meet a widening of the tile the block held before.
       That tile's widenings precede its end token, and the block is
       released only after rast has passed the token and the copy's last
       read has returned, more than ten clocks later. A widening that lands
       with the clear is therefore of the new tile. Case: P (shader depth,
       full-range widening) covers blocks 0 and 5 of tile N+2 in set 0.
       Block 0 is ready, but block 5 waits for the late quads of tile N.
       Block 5's bit is clear, so it leaves the depth test untested, and
       its widening is sent at t and lands at t+1. The clear lands at
       c > t+1 and sets the bounds to the clear value 0.5. P+1 (LESS at
       0.6) then fails block 5 from c+2, although P writes 0.9 there. Holding
       the widening until the quad stage does not help, because the block
       test of P+1 runs ahead of P's quads and would not see it pending.
     - high
     - None needed. A block waits at rast's depth test until its live ready
       bit is set, and only the choice to skip the test follows the
       registered bit, so block 5 of the case sends no widening before its
       clear. Rasterization now states the wait
     - assertions ``a_ready_before_visit`` and ``a_bounds_hold_widenings``
       (rast block checker, against a shadow of every widening sent) and
       ``a_widen_apart_from_clear`` (zs blocks checker), in every test;
       ``be_front_hiz_pending``, ``top_hiz_steps_*``
     - held in the ``.ci/run`` of 51adb0a
   * - R9-2
     - Blend and writeback says that a released block's ready bit rises
       when the copy's last read returns. Tile preparation raises the bit
       for rast in the clock after the clear. The depth test of
       Rasterization is safe only under the second. Case: block 5 is
       released at r, the next tile passes its window check at r+10 and is
       cleared then. A bit read set at r+1 would pair with the old tile's
       bounds (0.1 to 0.2), and a LESS block at 0.5 over a clear of 1.0
       would be dropped.
     - medium, specification
     - Blend and writeback now says that the ready bit for the next tile
       rises only once the block is released and prepared.
     - as R9-1
     - text changed
   * - R9-3
     - One ``bready`` serves setup and mask on the front-end master, and
       one ``rready`` serves cmd and mask there and pfetch and wb on the
       back end. Faults and abort holds only one requester's responses.
       Case: setup's report queue reaches its slack in clock n, and mask's
       has room. In n+1 the memory presents a record-write response. The
       registered ``bready`` of n+1 was fixed before ``bid`` was seen. If
       it is high, setup takes a report past its slack. If it is low,
       mask's fine-segment responses are held as well. Holding by ID would
       make ``bready`` follow ``bid`` in the same cycle, which Interface,
       Clock and reset forbids. wb's hold of the last beat of a row's
       burst likewise needs ``rid`` and ``rlast``.
     - medium, specification
     - None needed. A master's ready is the register-only ready of its
       arbiter's response skid, and a response for a requester that holds
       waits in that skid, which then holds every ID until the requester
       takes it, so no requester takes a response past its slack.
     - ``fault_fe_mask_read_held``, ``_evict`` and ``_alone``, the store
       hold tests, ``common_axi_rd_arb_*`` and ``common_axi_wr_arb_*``
     - passed in the ``.ci/run`` of 51adb0a
   * - R9-4
     - The Reset section of the architecture says that an access presented
       in the first cycle after reset is accepted one edge later. A stream
       beat presented then waits until a draw is open in clip, which needs
       CONTROL.enable and a ring read. A first-cycle test written from that
       sentence fails on the vertex stream.
     - low, specification
     - The Reset section now says so.
     - ``fault_top_reset_first_cycle``, ``fault_top_reset_mid_traffic``
       and their ``t16_p512_s1_q1`` versions
     - passed in the ``.ci/run`` of 51adb0a
   * - R9-5
     - A narrowing meets a widening that has landed for a primitive whose
       quads zs has not yet counted. Case: the last quad of P0 in block 5
       is taken by blend at u, so the block's count is zero from u+1. P1
       (shader depth) widened block 5 at u-1, and its quads are still in
       rast's quad stage. If zs narrows at u+1 to the range of the quads it
       has tested, P1's range is gone, and P2 (LESS) fails the block while
       P1 writes beyond it. The plan does not say what a narrowing writes,
       when a quad starts to count as in flight, or which write wins when a
       narrowing and a widening land in one clock.
     - high until shown otherwise, specification
     - None needed. zs narrows a block only at the clear that prepares it
       for a new tile, which Rasterization now states, so no narrowing can
       meet a pending widening
     - ``top_hiz_narrow``, ``top_hiz_narrow_held`` (no narrowing within a
       tile is seen, ``dv/known_issues.txt``, weakness:hiz-narrow)
     - passed in the ``.ci/run`` of 51adb0a
   * - R9-6
     - The retire stage passes its quad to the test pipe when the blend
       queue has room by its level. Case: blend's ready is low for 16
       clocks during a load stop, and the queue holds one entry less than
       its depth. Lane 0 retires quads at three positions in clocks n to
       n+2, and each sees the same level, because none has reached the
       queue yet. At the pipe's end two find the queue full. The plan gives
       neither the queue's depth nor whether room counts the quads in the
       pipe. It also gives no winner when an early beat and a retiring
       late quad need one tile RAM in one clock, which the ready to order
       must know a clock ahead.
     - medium, specification
     - Open
     - none yet
     - not run
   * - R9-7
     - The abort clears the tile slots, and walk restarts at set 0. The
       plan does not say what the blocks' ready bits and owner numbers
       hold after the abort, or which number the first tile of each set
       takes. Case: in a pass that loads, tile 32 (set 0, number 0 modulo
       16) has blocks 0 to 7 loaded and ready, and blocks 8 to 15 wait for
       tile 30. A bus error aborts. After the fault clear the first tile of
       the new frame opens set 0. If the bits survive and the numbers
       restart, rast enters blocks 0 to 7 with the aborted pass's data and
       bounds. If blocks 8 to 15 stay unreleased, their preparation never
       starts and the block hangs.
     - high until shown otherwise, specification
     - Open
     - none yet
     - not run
   * - R9-8
     - Only a tile offered in the first clock of an abort is said to be
       dropped. Case: walk's queue holds two tiles at abort clock a, and wb
       takes the first. If walk acts on the abort through a register, the
       second is still valid in a+1, and wb's ready for a+1 was formed in
       a. If it is taken and not dropped, its window check can raise a
       fault in the abort, which Interface, Abort excludes, or start a
       load.
     - medium, specification
     - Open. State the clock in which walk's valid falls, or that wb drops
       every tile it takes from the first clock of the abort on, unchecked.
     - none yet
     - not run
   * - R9-9
     - Timing budget gives the cycle, the add and the multiply, but not the
       port budget, which is 870 ps on each side of a boundary. A 32-bit
       add (1.1 ns) therefore cannot sit next to a boundary. The zs count
       selects and readies respect that. Rasterization says that
       register-file read data comes too late for an add, so later than
       0.64 ns. order offers a retired quad straight from its arrays' read
       registers. If those are the macro outputs, at most 0.23 ns of the
       output budget is left. The load path of R8-9, +609.2 ps at an input
       delay of 522 ps, has +261.2 ps at 870 ps.
     - medium, specification
     - Timing budget now states the port budget. The path from order's
       retire output into zs is timed linked.
     - ``make timing`` (linked chd_top) and ``make timing
       CHD_TOP=<unit>``
     - linked chd_top meets setup at every endpoint (+91.7 ps), chd_order
       alone +48.8 ps and chd_zs alone +54.5 ps
