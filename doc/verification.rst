Verification
============

The block is verified against one transaction-level reference model, written
in C++ from the interface specification without reference to the RTL. The
model takes the register settings, the command ring and the vertex beats, and
predicts every record, state record, fine word and coarse word of every pass,
the counters and the first fault record, and, given the harness shader
function, the shader requests, the resolved color surface, the depth store
and the scratch sample surfaces. Tests drive the block from C++ on Verilator
and compare what reaches memory and the shader with the model, bit for bit.
Where the model and the RTL disagree, the specification decides which one is
fixed.

Harness
-------

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - AXI4 memory
     - sparse, latency set per test (100 cycles for the targets), random ready
       backpressure on every channel, responses reordered across IDs,
       SLVERR and DECERR injected by address range or by count
   * - AXI monitor
     - every write checked against the windows and strobe rules of the
       specification, and every rule a master must keep (stable valid and
       payload, 4 KB boundary, ``wlast``, size, burst type, length)
   * - AXI4-Lite driver
     - register accesses, also in the first cycle after reset
   * - vertex stream
     - beats with restart flags and TLAST, random valid gaps
   * - shader
     - each request answered after 64 to 256 cycles in any order and on any
       lane, color, kill and depth from ``dv/harness/shader_fn.h``, which the
       model also calls; lost and mislabelled responses for fault tests
   * - watchdog
     - a cycle limit in every test, so a hang fails with a list of what was
       outstanding

The FP32 vertex arithmetic of the model is checked against 9,371 vectors
made with softfloatpy (``scripts/gen_fp_vectors.py``, output in
``dv/tests/cases``).

Invariants
----------

The three invariants of the block are checked on every test that renders:

* binning is conservative: the model checks that every tile holding a
  covered sample has the primitive's bit, and the front-end tests compare
  the block's own masks with that rule;
* each tile sees its IDs in strictly ascending order (an assertion in the
  walk checker, and the model's check), and blends commit per sample in API
  order (the order-list checker and bit-exact colors);
* shared edges are watertight under the top-left rule (the model's
  invariant tests on random meshes, and bit-exact coverage at the top level).

Assertions
----------

Every handshake, FIFO and unit invariant carries a concurrent assertion in a
bound checker in ``dv/checkers``, compiled into every bench. The checkers
also hold the test plan's cover points (``cover property``), which
``make coverage`` reports.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Tests
   * - triangle lists, strips and fans with restarts over several passes
     - ``fe_tri_mix_*``, ``fe_core_tri_mix*``, ``top_random_*``
   * - a pass filling at exactly PASS_PRIMS primitives in mid-strip
     - ``fe_pass_full_strip``, ``fe_t16_pass_full_strip``,
       ``fe_p512_pass_full_strip``
   * - 256 state changes in one pass
     - ``fe_state_256``, ``fe_p512_state_256``, ``fe_core_state_256``
   * - NaN, infinite, zero, denormal and negative w
     - ``fe_bad_w``, ``model_fp``
   * - vertices at -4096 and just below 4096
     - ``fe_guard_edges``, ``clip_edges``
   * - one triangle over all 4,096 tiles, then small triangles over a fine
       region of random bits
     - ``fe_full_screen_spill``, ``fe_core_spill``; at the top level
       ``top_all_tiles`` (``make test-long``)
   * - 16-pixel tiles, bottom half of a 2048x2048 target
     - ``fe_t16_bottom_half``
   * - four triangles meeting at a tile corner
     - ``top_tile_corner``
   * - a tile whose mask is all ones
     - ``top_mask_all_ones``
   * - two same-pixel quads returned in reverse order
     - ``top_reverse_return``, ``order_reverse``
   * - every ID a different triangle in two passes
     - ``top_id_reuse``, ``top_p512_id_reuse``, ``be_front_reuse``
   * - depth bounds with quads in flight
     - ``top_hiz_in_flight``, ``be_front_hiz``
   * - 1920x720 and 1000x600 with the window set to the surface
     - ``top_odd_1920x720``, ``top_odd_1000x600``
   * - reset alone in mid-traffic, access in the first cycle after reset
     - ``fe_reset_mid``, ``top_reset_mid``, ``fault_*_regs``
   * - an AXI error on a fine-mask read while the next pass bins
     - ``top_fault_fine_read``, ``top_fault_fine_read_last``
   * - every fault code, lost records, restart after the clear
     - ``fault_fe_*``, ``fault_top_*``
   * - 2,000 fuzzed command and vertex streams
     - ``fault_fe_fuzz_1`` to ``_10``, ``fault_top_fuzz_*``
   * - binner and back-end rates
     - ``fe_binner_rate``, ``top_rate_rgba8``, ``top_rate_rgba16f``,
       ``top_q1_rate``

Unit benches cover the units that are hardest to reach from the ports:
the FP32 and FP16 blocks (``fp``, ``hp``, exhaustive over FP16 inputs),
``clip``, the front end without cmd (``fe_core``), walk, pfetch and rast
together (``be_front``), ``order``, ``blend`` and ``wb``, and the common
modules. Each runs at more than one build where the parameters change it.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal``. The iterator
proof shows that every set bit is visited exactly once and in ascending
order. It is a full proof at 8 bits with one slot and 16 bits with two, and
a bounded check to depth 12 on the 64-bit, two-slot iterator of the design.
The order proof shows that retire never reorders quads at one position, as a
bounded check to depth 20 on four tags and two positions, with a cover task
that reaches a reversed response and an issue and retire meeting in one
clock.

Coverage and mutants
--------------------

``make coverage`` builds the selected benches with line, branch and
cover-point coverage, merges the runs and fails below 90% lines or branches
of ``rtl/``, or on a cover point never hit. Exclusions are listed in
``dv/coverage/exclusions.txt`` with their reasons.

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults, drawn once with
``shuf`` across the units (``scripts/mutants.py draw``), half of them in
control logic. Each row names the unit test that must catch it. These are
deliberate test bugs: ``make mutants`` applies each one to a copy of the tree
and runs its test, and only a failing test (a check, an assertion or the
cycle watchdog) kills it. A build error or a wall-clock time-out is no kill.

What is not run
---------------

Coverage, the proofs, the mutants and ``make test-long`` are not part of
``.ci/run``. Synthesis and layout (``make synth``, ``make pnr``) have not been
run, so the 575 MHz clock is not yet shown. ``dv/known_issues.txt`` lists
every failing test, missed target and known weakness.
