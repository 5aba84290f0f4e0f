Architecture
============

Chinde-TBR bins and renders in zones. The front end turns clip-space
vertices into setup records and records, for every tile, which primitives of
the current pass may touch it. The back end visits the tiles one after
another, rasterizes the primitives recorded for each tile in primitive order,
tests depth and stencil, has the quads shaded, restores primitive order where
shaded quads overlap, blends them into an on-chip tile buffer and writes the
finished tile to memory. Two pass buffers let the back end render one pass
while the front end bins the next.

The whole block runs on one clock, ``clk``, at 575 MHz and has one
active-low asynchronous reset, ``rst_n``.

.. code-block:: text

                         AXI4-Lite (registers)
                                 |
   ring, via FE master ------> [cmd] ------> irq
                                 |  state and draw tokens
                                 v
   vertex stream ----------> [clip] --> [setup] --> [bin] --> [mask] <--> coarse SRAM x2
   (AXI4-Stream, 128 bit)                   |                    |              |
                                            | records            | fine         |
                                            v                    v segments     |
                           ========== FE AXI master (256 bit) ==========        |
                                                                                | coarse
                                                                                v rows
   BE AXI master <-----> [pfetch] <------------- fine-word requests ---------- [walk]
   (256 bit)       ^         |
                   |         | primitive IDs and records, in order
                   |         v
                   |      [rast] ---> [zs] (early) ---> [order] <-----> shader
                   |                                       |
                   |                                       | retire
                   |                                       v
                   |                    [zs] (late) ---> [blend] ---> [wb]
                   |                                                    |
                   +------------------ tile store and load -------------+

Build parameters
----------------

Four parameters size the block. The render target is at most 2048x2048
pixels in every build and need not be a multiple of the tile size. Pixels
outside the render-target width and height are never rasterized, loaded or
stored.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
   * - ``TILE_SIZE``
     - 16, 32
     - 32
   * - ``PASS_PRIMS``
     - 512, 1024, 2048
     - 2048
   * - ``SAMPLES``
     - 1, 4
     - 4
   * - ``QUADS_PER_CLOCK``
     - 1, 2
     - 2

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Unit
     - Function
     - Rate
   * - cmd
     - Ring fetch, packet decode, opcode and range checks, state vector,
       registers, fault log, abort control, watchdog, interrupt
     - one packet dword per clock
   * - clip
     - Primitive assembly (lists, strips, fans, restart), NaN and infinity
       drop, frustum cull, guard-band test, clipper, perspective divide,
       viewport transform to 8 fraction bits, point and line expansion
     - one vertex per clock, clipped primitives slower
   * - setup
     - Edge equations, face and zero-area rejection, bounding box, depth
       plane, reciprocal area, primitive ID and state index, record writer
     - one triangle per clock
   * - bin
     - Pass allocation and flush, tile coverage
     - one aligned 2x2 tile group per clock
   * - mask
     - Coarse SRAMs, write-combining buffer (WCB) of fine segments, fills,
       evictions, coarse row updates, fast clear
     - one block record per clock
   * - walk
     - Tile walker, 32-bit coarse iterator, 64-bit fine iterator
     - two primitive IDs per clock, ascending
   * - pfetch
     - Fine-word and record reads (32 outstanding), record and state
       caches, in-order return
     - two lookups per clock
   * - rast
     - Per-tile edge setup, 8x8 block reject and accept, hierarchical
       depth reject, sample coverage under the top-left rule, sample depth,
       barycentrics
     - two quads per clock of one primitive
   * - zs
     - Two depth and stencil tile buffers, early test, per-block depth
       bounds, late test at retire
     - two quads per clock each way
   * - order
     - 512 quad tags, shader request and response, per-position ordering,
       retire
     - two quads per clock each way
   * - blend
     - Two color tile buffers, format conversion, blend equations, write
       masks
     - two opaque quads or eight blended samples per clock
   * - wb
     - Tile store (box resolve or samples), tile load, 256-bit bursts,
       window checks
     - one beat per clock

The rates are peaks, with every port ready.

Front end
---------

Command fetch
~~~~~~~~~~~~~

cmd reads the ring in 256-bit beats between the head and tail registers and
decodes packets made of 32-bit dwords. The packets are NOP, SET_STATE, DRAW
and END_FRAME. cmd holds the current state vector and sends state and draw
tokens to clip on one in-order stream, so a state change applies to every
draw after it. A DRAW packet gives a topology and the number of stream beats
that the draw takes.

Vertex processing
~~~~~~~~~~~~~~~~~

Vertices arrive on the 128-bit AXI4-Stream as FP32 x, y, z and w. A beat with
``TUSER[0]`` set is a restart and carries no vertex. ``TLAST`` marks the last
beat of a draw, and a draw whose ``TLAST`` is not on its counted last beat is
a fault.

clip drops a primitive when any coordinate is NaN or infinite. It classifies
each vertex against the view volume with the distances that the clipper also
uses for interpolation:

.. list-table::
   :header-rows: 1

   * - Plane
     - Inside when
   * - near
     - z >= 0
   * - far
     - z <= w
   * - minimum w
     - w >= W_MIN, with W_MIN = 2^-20
   * - guard band (four planes)
     - x and y within [-4096, 4096) pixels after the viewport transform

The minimum-w plane keeps the perspective divide finite without treating
w <= 0 as outside the near plane, so geometry drawn with reversed depth is
kept. A primitive wholly outside one plane of the view frustum is culled.
A primitive that
crosses the near, far or minimum-w plane, or has a vertex outside the guard
band, is clipped against all seven planes and leaves the clipper as a
triangle fan. The divide uses a reciprocal seed table and Newton-Raphson
steps. The viewport transform produces signed fixed point with 8 fraction
bits. A primitive that holds a NaN or infinite value after clipping or
after the divide is dropped, so the fixed-point conversion never receives
one. Points become squares of the point size and lines become parallelograms
of the line width across their minor axis, each as two triangles that setup
never face-culls. Every FP32 operation rounds to nearest even and flushes
denormals to zero, so the reference model can match it bit for bit.

The clipper sits between primitive assembly and the expansion of points and
lines. A primitive that needs it is loaded into a polygon buffer of two banks
of ten vertices, the largest polygon that seven planes can leave of a
triangle, and assembly behind it stalls until its fan has left, so
primitive order is kept without a reorder buffer. The buffer takes one write
a clock, so the primitive waits at the clipper's input for two clocks while
its first two corners are written and is taken with the third. Each corner
is written a clock after it is presented, and the write enable and address of
the buffer's macros are taken from registers rather than from the clipper's
input. The distances of the polygon to every plane not yet applied are
computed in one sweep, so a
plane that cuts nothing costs a single cycle. They use two multiplies and an
add of the interpolation lanes, which are idle until the distances are
known. A cutting plane sends its edges with their endpoints in
canonical order, one per clock, and each crossing edge through a reciprocal
and six interpolations. The interpolations run three at a time (x, y and z,
then w and the two source weights), so a crossing edge holds the next edge
for a clock. The clipper has no divide of its own. The reciprocal of each
crossing edge and the projection of the final corners are issued into the
divide, viewport and fixed-point stages of the vertex pipeline, where a
clipper operand takes the input slot of the clock in which it is issued and
the viewport words of the clipped primitive replace those of the stream.
Primitives that need no clipping pass the clipper without delay.

The vertex pipeline does not stall. A stream item carries only its operands,
and a viewport word of a state token, through the stages, and x, y and z wait
for the reciprocal of w in a RAM written every clock and read 21 entries
behind. Everything else assembly reads (item kind, token fields, clip-space
coordinates, outcode and the NaN flag) waits in a side queue from the input,
and the screen position joins it in a result queue at the end of the
pipeline. Both queues are
one-read one-write RAMs behind the wrapper with 64 entries, more than the 35
stages, so the stream keeps one vertex per clock while assembly takes it. When
the clipper holds assembly, the stream fills the queues and then waits at the
input, and the arithmetic is left free for the clipper. A result that assembly
takes as soon as it leaves the last stage bypasses the queue, so the queues
add no latency.

The clipper's sequencer is in ``chd_clip_polygon``. It issues work to three
pipelines, each in its own module, which read the polygon buffer through three
copies, each returning an entry a clock after its index. The buffer and its
writes are in ``chd_clip_polygon_buffer``, and every copy takes the same
writes. ``chd_clip_polygon_distance`` holds the band
constants, the distance table and the per-plane outside flags,
``chd_clip_polygon_edge`` orders the endpoints of each crossing edge and
interpolates the new vertex in lanes that also form the distances, and
``chd_clip_polygon_fan`` sends the final corners to the vertex pipeline,
converts their weights and builds the fan triangles. The vertex pipeline and
its queues are in ``chd_clip_vertex``.

Triangle setup
~~~~~~~~~~~~~~

setup computes the edge equations (44-bit products over three stages), the
signed area, the bounding box and the depth plane. It rejects back or front
faces as the cull state selects and triangles of zero area, and culls a
triangle whose box misses the render target. Only a triangle that survives
receives the next primitive ID of the pass. The reciprocal of the area comes
from a pipelined table and Newton-Raphson unit and feeds the depth plane and
the barycentrics.

Each primitive is written as a setup record of two 256-bit beats.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Beat
     - Contents
   * - 0
     - Three vertex positions (21-bit signed, 8 fraction bits), the depth
       plane (24-bit depth at the first vertex and two FP32 gradients), the
       reciprocal area (FP32, its sign is the face flag) and the 8-bit state
       index, 254 bits in all
   * - 1
     - Source record: the source primitive number and, for each corner, its
       clip w and its barycentric weights in the source primitive

The block reads only beat 0. The shader reads the source record by pass and
primitive ID, which every quad carries, because culling and clipping change
the primitive IDs and a clipped corner is a new vertex. When the draw state
has changed since the last record of the pass, setup first writes a 256-bit
state record (depth, stencil, blend, write masks, late-depth flag) and takes
the next state index.

A pass ends when its primitive IDs run out, when its 256 state indexes run
out, or at END_FRAME. setup then sends a flush token and waits until bin
grants it the other pass buffer. A strip or fan in progress continues in the
next pass with its assembly state intact. A frame has at least one pass,
which may be empty. The render-target state is latched at the first draw of
a frame, and a change takes effect at the next frame.

Binning
~~~~~~~

bin clamps the bounding box to the render target. A box of at most 2x2 tiles
is binned from the box alone. A larger primitive is stepped over its box in
aligned 2x2 tile groups, and each tile is tested conservatively at its
corners against the edges, so a tile that holds any covered sample is always
marked. Each step sends one block record (primitive ID, block index, tile
mask) to mask.

Masks
-----

Tiles are grouped into blocks of 4x2 tiles. Each pass buffer has a coarse
SRAM with one row per block. A row holds the coarse words of the eight
tiles, ``PASS_PRIMS``/64 bits each, so one buffer holds
(2048/``TILE_SIZE``)² × ``PASS_PRIMS``/64 bits: 512 rows of 256 bits
(128 Kbit) in the default build and 2,048 rows (512 Kbit) with 16-pixel tiles
and 2,048 primitives. Coarse bit g of a tile is set exactly when the fine word
of that tile for primitive IDs 64g to 64g+63 is nonzero in memory.

A fine segment holds the eight 64-bit fine words of one block for one group
of 64 IDs. The segment of group g and block b is stored at fine base +
(g × blocks + b) × 64. Primitive IDs arrive in ascending order, so only the
current group is open and entries of older groups are closed.

The WCB has 64 entries of 512 bits, fully associative on the block index of
the open group. A hit ORs the ID bit into the words of the tiles in the
record mask. A miss takes a free entry, or else a closed entry that is not
waiting for a fill, or else an open entry that is not waiting for a fill.
Taking an open entry spills it and marks its block spilled for the current
group. When every entry is waiting for a fill, the record waits.

An eviction writes the segment with byte strobes on its nonzero words only
(a single beat when one half is empty). After the write response it updates
the coarse row with a read-modify-write that sets the bits of the written
words. A miss on a spilled block allocates an entry, reads the segment back
once the coarse row update of every eviction of that segment has been
written, and ORs in only the words whose coarse bit for the open group is
set. Every other word belongs to an older pass and must not be merged. An
entry is never evicted before its fill has been merged, so at most one write
of a segment is outstanding. Spilled flags clear when the group advances.

A flush evicts every entry and waits for every write response of the pass,
records included, and for the coarse updates, before bin hands the buffer to
the back end. Each coarse SRAM has a valid flag per row, and a row whose flag
is clear reads as zero, so a released buffer is cleared in one clock.

Pass buffers
------------

.. list-table::
   :header-rows: 1

   * - State
     - Owner
     - Left when
   * - free
     - none
     - setup is granted the buffer at the start of a pass
   * - binning
     - front end
     - the flush has every write response and coarse update
   * - ready
     - none
     - the back end has finished the previous pass
   * - rendering
     - back end
     - every tile of the pass is stored

The two buffers are used alternately, starting with buffer 0 after reset and
after an abort, and passes are rendered in the order in which they were
binned. Each pass has a memory region for records, state records and fine
segments at a base from registers, and the region is checked against the
bin window register before the pass starts. A pass descriptor travels with
the buffer and holds the pass number, the first-pass and last-pass flags of
the frame, the primitive count and the render-target state.

Back end
--------

Tile walk and fetch
~~~~~~~~~~~~~~~~~~~

walk visits every tile of the render target in block order. For each tile it
opens a tile buffer set, the two sets in turn from set 0 after reset and
after an abort, reads the tile coarse word, runs the 32-bit iterator
over the set groups and asks pfetch for each fine word. The 64-bit iterator
yields up to two IDs per clock, lowest first. Tile begin and end tokens travel
in order with the IDs. walk and pfetch run at least one tile ahead of rast to
hide memory latency.

pfetch issues the fine-word and record reads with up to 32 reads outstanding
on the back-end master and returns data in request order. A record cache
indexed by primitive ID and a small state cache serve primitives that span
several tiles. Both caches are tagged with the pass, so an entry never hits
in a later pass. The queues and skids inside pfetch take their readies from
registers alone, because every valid that meets one comes from a register
that the reset clears.

Rasterization
~~~~~~~~~~~~~

rast evaluates each edge at the tile origin with multipliers and then steps
by additions. It clamps the box to the tile and walks 8x8 blocks. A block
wholly outside an edge is skipped. A block is also skipped when its nearest
depth fails against the block bounds held by zs, unless the hierarchical
reject is disabled for the state. It is disabled when the state has shader
depth, and when stencil is enabled with a stencil-fail or depth-fail
operation other than KEEP and a nonzero stencil write mask, because such
blocks must still update stencil or may pass by the depth the shader writes.

Before any quad of a primitive leaves rast, the bounds of its blocks are
widened by the depth range that the primitive may write (the full range for
shader depth). zs narrows the bounds of a block only at the clear that
prepares the block for a new tile, when no quad of the block is in flight,
so the bounds always contain every depth the block will hold. wb's clear sets the bounds of a block to the clear value, or to the full
range for a block that is loaded, and replaces a widening of the block that
lands in the same clock, because such a widening can only be of the tile the
block held before.

zs takes each widening through an input register, and rast registers the
bounds of the block that enters its depth test, so a widening that rast sends
in clock t is in the bounds that rast tests against from clock t+3. The test
therefore treats the widening in rast's output register and those of the two
clocks before it as pending. A block is dropped only when it fails against the
registered bounds and against each pending widening of the same block, which
equals a test against their union. A block waits at the test until its ready
bit is set, so none of its widenings leaves rast before wb's clear of the
block. The ready bit is also registered with the bounds, and a block whose
bit was still clear then is emitted without the depth test, because its
registered bounds may predate that clear.

A block wholly inside every edge is emitted without sample tests.
Other blocks are tested per sample under the top-left rule with the standard
4x rotated-grid pattern. rast emits up to two quads of one primitive per
clock, always one in an even and one in an odd quad column, so the two never
meet in one bank. A quad carries its position, pass and primitive ID, 16
coverage bits, the depth of each covered sample and the barycentrics of each
pixel center relative to the triangle as rasterized.

The setup, block and quad pipelines of rast each advance on an enable that is
computed from their own registers. Setup and the block test each end in an
output register with one spare entry, so a stall downstream reaches their
enables one clock later and never in the cycle in which it appears. A block
that the depth test drops still waits for room in that output, which keeps
the compare against the zs bounds off the enables.

The readies between the stages of rast do not depend on the reset. Every
valid that meets one comes from a register that is held clear in reset, so a
transfer cannot complete there, and only the ready at the pfetch port is gated
by ``rst_n``, as the last gate before the port. The queue of tile tokens, the
queue of primitive constants and the long delays of setup are held in
register files, so the flip-flops of the pipelines carry only what their own
stages use. The quad stage reads the primitive constants from a register
behind their queue, because the register file's read data comes too late in
the clock for the adds of the quad stage's first step. The edge products of
setup and the barycentric products use radix-4 Booth multipliers, and the
sixteen barycentric products share one recoding of the primitive's area
reciprocal.

rast takes the abort through a register before it fans out. The stages, the
queues, the tile credits and the input register are flushed from the second
clock of the abort, and the push into the output register does not see the
flush, which keeps the abort off the quad stage's enable. The abort itself
holds the beats to zs low from its first clock, and the widening and
tile-done pulses from its second. Tokens taken from pfetch, queue pops and
blocks or quads that move in the first clock are flushed with the rest in the
second, and a beat that reaches the output register then is drained and never
sent. rast can report quiet from the fourth clock of the abort at the
earliest. The flush also lasts one clock past the end of the abort. It finds
rast empty, because the back end leaves its abort only after three quiet
cycles, and no pass reaches it before the fault is cleared.

Depth and stencil
~~~~~~~~~~~~~~~~~

zs tests depth and stencil early when the state has neither discard nor
shader depth and no late quad is outstanding at the quad position. Otherwise
the quad is marked late and tested when it retires. zs counts the late quads
outstanding at each position itself, because they come back through it.
The count of each quad is read from the table as its beat enters the early
stage, a register behind the input skid, and is updated there with every
change at its position until the beat leaves. The barycentrics take no part
in the tests, so they wait in a side queue from the input to the early queue
and meet their quads again there. Early tests update the tile
buffer and the block bounds (kept conservative) and drop quads whose coverage
becomes empty. The depth and stencil buffers
are double-buffered so that the late quads of one tile can finish while the
next tile starts.

Each of the two depth and stencil buffers is split into two banks by quad
column parity, so zs holds four tile RAMs, each with one read and one write
port. A test reads the stored quad in its first stage and writes the result
from a write register per RAM one clock after its second stage, so every
macro mask pin is driven by a register of its own group. The second stage
sees the clear value of a cleared quad or the RAM word, under the write in
the write register and the write of the clock before, which the read could
not see. Quads that pass the early test wait for order in an eight-entry
queue held in a RAM, which is read one clock ahead so that its output is the
head.

Each lane takes a quad retired by order into a register stage, where the
kills and depth of the shader are applied. The quad goes on to its test pipe
in a clock in which its blend queue has room and no copy read takes its
RAM. The ready to order is a register. It is set only when the
stage will be empty or will pass its quad on in the next clock, which zs
knows a clock ahead: a copy read owns its RAM in the clock after wb's request
is taken, and the room in the blend queue of the next clock follows from its
level and this clock's push and pop. The coverage of a retired quad goes to
blend straight from its test pipe when no older coverage waits for blend,
which makes up for the clock of the stage.

The late count of a position falls when its late quad leaves the stage for
the test pipe, so an early quad tested at that position afterwards reads the
RAM after the late one. The count of quads in flight in a block falls as
blend takes the quad. Every other change of the count is applied ahead, and
blend's takes only select that result or a count one or two below it,
because they follow blend's ready late in the clock. The quads that order
discards in an abort lower both counts a clock after the discard, from a
register. zs is quiet only while the stage and that register are empty.

wb reaches the tile RAMs through one read and one write port per bank.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``wb_zs_rd_valid``, ``zs_wb_rd_ready``, ``wb_zs_rd_set``,
       ``wb_zs_rd_quad_x``, ``wb_zs_rd_quad_y``
     - in, per bank
     - copy read of one quad
   * - ``zs_wb_rd_valid``, ``zs_wb_rd_data``
     - out, per bank
     - copy read data, three clocks after the read is accepted
   * - ``wb_zs_wr_valid``, ``zs_wb_wr_ready``, ``wb_zs_wr_set``,
       ``wb_zs_wr_quad_x``, ``wb_zs_wr_quad_y``, ``wb_zs_wr_data``,
       ``wb_zs_wr_mask``
     - in, per bank
     - load write of one quad under a per-sample mask
   * - ``zs_wb_wr_done``
     - out, per bank
     - one pulse per load write once it is in the tile RAM
   * - ``wb_zs_clear_valid``, ``wb_zs_clear_set``, ``wb_zs_clear_block``,
       ``wb_zs_clear_load``, ``wb_zs_clear_value``
     - in
     - block prepared from the clear value, or to be loaded

A copy read takes the read port of its RAM in the clock after it is
accepted, and an early beat or a retiring late quad that needs the same RAM
waits for that clock. The copy reads a block whose quads have all retired,
and the next tile of the set waits for that block's release, so serving the
copy first never holds back a quad that could otherwise go on. A load write
takes the write port of its RAM in a clock in which no test owns it.

Bit b of ``zs_wb_wr_done`` pulses for one clock once for every load write
accepted on bank b (``wb_zs_wr_valid`` and ``zs_wb_wr_ready``), in acceptance
order, in the clock after the write is in the tile RAM. A read issued in the
pulse's clock therefore sees the write. The pulse comes at least three
clocks after the write is accepted, later while tests hold the write port.

Ordered retire
~~~~~~~~~~~~~~

order gives each quad one of 512 tags and sends it to the shader. Responses
carry the tag and return in any order. The quad context (position,
coverage, sample depths, state) is written at issue into a context array and
the shaded colors at response into a color array. Each array is banked by tag
parity with one read and one write port per bank, and each bank has a short
response queue.

order's ready to zs is a register. It is high while both banks will have a
free tag and both lanes room in their request queues in the next clock, so a
beat taken outside an abort is issued in that clock. In an abort the ready
follows the abort one clock late and the beats taken are dropped. A beat
taken without room in the clock after an abort is dropped as well, which
needs a bank whose tags all wait for responses the shader has lost.

The quads at one position of one tile buffer set form a list in issue order.
A quad retires when its response has returned and every older quad at its
position has retired. Quads at different positions retire freely, two per
clock, one from each color bank. The lists are held as a
tail per position, a next pointer and a position per tag, and head, tail and
returned flags per tag, updated over two stages with forwarding. The tail,
next and position tables are RAMs. The tail is read in the first issue stage
and used in the second. The next pointer and position of a tag are read in
the clock in which the tag is loaded into the retire slot, and again in every
clock that it waits there, so they are ready when it retires.

A 512-bit vector holds the tags outstanding at the shader. A tag's bit is
set in the clock after its request is taken and cleared in the clock after
its first response is taken. Each response is judged in the clock the port
takes it, against the vector and the takes of the clock before, which the
vector does not show yet. The verdict travels with the response through the
lane skid and the bank queue. The list accepts a response judged outstanding
and drops any other one, which the bank reports as a fault. A tag returns to
the pool when its quad has retired and the list has taken its response.

Each bank holds one quad about to retire in a retire slot. The quad in the
slot reads the lists and the two arrays when the bank's retire output is free
or is taken in that clock, and the slot is refilled in the same clock. The
retired quad is offered to zs straight from the read registers of the two
arrays, which hold it until zs takes it, so a bank has no retire queue. A quad
made ready by the second list stage goes into a free slot directly, either the
successor of a retiring quad at its position, which has priority, or a quad
whose response finds it oldest at its position. Every ready quad also enters a
ready set, from which the pick fills the slot in clocks with no direct load.
The pick sees the ready set one clock late and skips the group of tags it took
in the previous clock. A quad stays in the ready set until it leaves the slot,
so the slot's tag is masked out of the pick. A list of returned quads at one
position retires one quad every two clocks.

Blend and writeback
~~~~~~~~~~~~~~~~~~~

At retire, late quads pass through zs first. blend converts the FP16 colors
of the shader to the target format, applies the blend equation per sample
and writes the covered samples under the write mask. One FP16 datapath serves
every format, with rounding as the interface specification defines it.

blend splits its tile buffers into two banks by quad column parity, and each
bank has four sample units. An opaque quad gives every unit one pixel. A
blended quad gives every unit one pixel when there is one sample per pixel,
and otherwise takes one clock per pixel with every unit on one of its samples.
The bank makes the one-minus of the blend constant, and in the second case of
the source color, once for its four units.

A blended quad reads its tile RAM word in the clock of its first slice, and
that read waits until no slice of the same word is left in the bank's
pipeline, which is 15 clocks from issue to write. The word is held for the
quad's other slices, whatever the RAM reads between them. A quad whose draw
does not blend reads no word. Its partial write mask is applied by the
RAM's bit mask, so its pixel slices never use a destination. order retires the next quad
at a position soon after the one before it, often one or two quads later in
the same lane, so each bank takes its quads into a window of four entries. The
window offers the bank the oldest quad whose word will be out of the pipeline
in the next clock, or the oldest quad when none is. The window registers the
word of the quad it offers as it chooses it, and that register is the read
address of the tile RAM. A quad never passes an older quad of its own
position, so blends still commit per sample in API order, and the blocks of
the quads in the window read busy to wb.
``blend_rate`` measures the rate on two blended RGBA16F 4x layers over one
tile.

With 32x32 tiles each set fills one row of 128-word macros and has a RAM of
its own, with its own write port. With 16x16 tiles both sets share one macro
row and one RAM. A load write from wb goes to the tile RAM in the clock it is
taken, straight from the port. Each bank therefore has a load ready per set
(``blend_wb_wr_ready`` bit 2b+s for bank b and set s), and wb takes a load
with the ready of the load's own set. That ready is registered from the
stage before the result write, so it is high exactly when no blend result
goes to the set's RAM in the next clock, and it never depends on the load's
valid or payload. The loads of the set being prepared then go in beside the
rendering of the other set. With 16x16 tiles both bits are high only in a
clock with no result write. A load that has been offered for 8 clocks without
being taken stops the issue in its bank until it is written or its valid
falls, the remaining slices of a quad already started included. wb drops its
load data in an abort, and a load withdrawn that way leaves no stop behind. A load is therefore written at
most 23 clocks after it is first offered (8 of waiting and at most 15 for the
pipeline to drain), and the bank's issue stops for at most 16 clocks for each
load. The done pulse of a load follows in the clock after its write.

Tile buffer sets are released block by block, on copy. Once rast has passed
the end token of a tile and every quad of an 8x8 block has retired, wb copies
the block out of the color tile buffer, and out of the depth/stencil buffer
where that surface is stored, into its store buffer. The copy reads two quads
a clock from each buffer, one per parity bank, and its reads take the color
buffer's read port ahead of blend's reads. The block is released as soon as
the last read of the copy has returned, so a release never waits for a burst
or a write response. The next tile may enter the block once it is released
and prepared, and its ready bit for rast rises only then, as the next section
describes. In a pass that loads, the copy of a tile starts only after
the whole tile has been loaded.

Tiles are copied in the order walk opened them, and the blocks of a tile as
they retire, lowest block first when several are ready. A tile's blocks are
all taken before any block of the next tile. The copy and the store buffer
keep that order, so the stores of one tile position from two passes reach
memory in pass order. Tiles are numbered per set with four bits, more than
the two tiles a set holds, so that a block's owner never aliases the tile
that rast is on.

Tile preparation
~~~~~~~~~~~~~~~~

walk hands every tile it opens to wb through a tile queue of two entries
beside the ID stream. An entry holds the tile set, the tile position, the
pass number, the pass buffer, the frame flags, the last-tile flag of the pass
and the render-target state. walk opens the two tile buffer sets in turn,
starting with set 0 after reset and after an abort. wb takes the entry into a
slot of its set once the tile two before it in that set has completed, which
is normally while rast is still on earlier tiles. Because the set of the next
tile is known ahead, the ready toward walk is formed from registers alone. A
tile offered in the first clock of an abort is accepted and dropped,
as walk flushes its queue in the next clock. wb then checks the tile against
the render-target window and works out the pixel extent of every block. The
begin token still travels with the IDs and orders the tile's quads in rast,
zs and order, but wb does not act on it.

A block is prepared for the new tile as soon as the previous tile of the set
has released it and the new tile has passed its window check. A tile that
starts from the clear values sets the block's clear flags in zs and blend,
and the block is ready (its ready bit rises for rast) in the clock after
that. A tile that loads sends a load job for the block at the same point, as
long as no tile that wb took before it still has a block to prepare, so the
loads go out in tile order and the tile that rast needs next is loaded first.
Without that rule blocks of set 0, which are picked first, would take the
read bandwidth from an older tile of set 1. The block is ready once zs and
blend have both reported the last load write of the block in their buffers.
No fixed delay is involved. zs and blend pulse
``zs_wb_wr_done`` and ``blend_wb_wr_done`` once for every load write, per
bank and in the order they took the writes, in the clock after the write is
in the RAM. wb counts the writes taken and the pulses returned on each of the
four ports, and a block is loaded when every port has returned as many pulses
as it had taken writes up to the block's last write.

A load job reads its block a pair of pixel rows at a time, both color rows
and then both depth/stencil rows, with up to 16 bursts outstanding. Each
quad is written once, with both of its pixel rows, so a 32x32 tile takes 128
load writes on each color bank. blend writes a load into the set being
prepared beside the result writes of the other set (see Blend and
writeback). A row whose writes wait holds the last beat of the next row's
burst with ``rready`` low.

Two rules keep preparation ahead of rast from overtaking memory or the copy:

* the loads of a pass start only once the previous pass of the frame has
  been released (see Copy and store), so a tile of the later pass may be
  taken and checked early while its blocks wait;
* a block is copied only once it has been prepared for its own tile, cleared
  or loaded with its last write reported, so an empty tile that rast passes
  in a few clocks cannot copy a block whose load is still on its way.

A window fault is raised when the tile is checked, which can be while
earlier tiles are still rendering. The failing tile is never prepared, so
rast never enters it, and the earlier tiles finish under the abort rules.

Copy and store
~~~~~~~~~~~~~~

The copy path has four stages:

* a job pipeline computes the block's row addresses, and the tile row's, from
  the tile's surfaces;
* the reader fetches the block a quad row at a time into four staging
  buffers, color and depth/stencil together, and starts a row in the cycle
  the previous one issues its last reads, or in the cycle a job reaches an
  idle reader;
* the sequencer takes each pixel row of a staged quad row, color before
  depth, through the format and resolve pipeline, which writes one 256-bit
  beat a clock into the store buffer;
* the drain forms the bursts, reads their beats back and issues them on the
  back-end master with one AXI ID.

The staging buffers are held in eight one-read one-write RAMs of four
entries, one for the color and one for the depth/stencil of each quad of a
quad row, so the two quads that arrive in a clock from each tile buffer are
written to different RAMs. The sequencer reads all eight at the buffer it
takes next, a clock ahead of its first beat. A buffer is therefore handed to
the sequencer one clock after its last quad is written, because a read in
the clock of that write returns the old entry. The clock is lost only while
the sequencer waits on the copy, so it adds latency but not throughput.

The format and resolve pipeline registers the beat's pixel row of the
staging read, with the beat's fields, in the clock after the sequencer
issues it. The staging read address is the sequencer's next buffer, so the
read multiplexer of all eight RAMs sits behind that register's fanout, and
the resolve starts from the registered row. The fp16 resolve then takes 11
clocks, and the other beats (sample rows and the integer resolve of RGBA8
and RGB565) must reach the store buffer in the same order, so every beat is
written at the end of those 11 clocks, 12 clocks after it was sequenced.
The commit that queues a row's burst leaves the last resolve stage, a clock
ahead of the write of the row's last beat. The drain reads a burst's first
beat two clocks after it takes the burst at the earliest, so every beat it
reads has been written.
Only its valid, commit and fp16 flags run beside the resolve lanes. Its
data, store buffer address and strobe fields wait in a side queue of 16
entries and are read out as the beat reaches the end. The pipeline takes a
beat every clock and never stalls, and a buffer is freed as its last beat is
sequenced, because the pixel row has been registered by the time the buffer
can be written again.

Copy time per block, with the read ports and the store buffer free, is set
by the larger of the reads (8 clocks) and the beats written (8 for RGB565 and
RGBA8 resolve, 16 for RGBA16F resolve, and ``8 * SAMPLES * bytes / 32`` per
surface for sample stores), plus about 15 clocks from the job to the return
of its last read. A 32x32 RGBA8 tile is copied in 128 clocks of its 293.

The store buffer is a 4 KB one-read one-write RAM of 128 beats in every
build, kept as 32 chunks of four beats. A pixel row that needs more than
four beats takes an aligned pair of chunks. In the last pass of a frame the
color of a block is box-resolved on its way in, and each pixel row of the
tile has its own chunk, taken by the first block of its block row to be
copied and filled by the others. The row's burst is queued when the last of
them has written it, so the buffer holds a whole RGBA8 tile, or two block
rows of RGBA16F. Sample rows (scratch color and depth/stencil, and the depth
store of the last pass) take a chunk each and are queued as soon as they are
written. A burst may be taken from the clock of its commit, which comes a
clock ahead of the write of its last beat, and its first beat is read two
clocks after the take, so every beat read has been written. The drain
splits a row that crosses a 4 KB boundary into two bursts and frees the chunk
when its last beat has been read out.

A block row whose chunks were taken as its blocks arrive could leave no
chunk for the blocks that would complete it. wb therefore counts chunk
credit: a render-target block row takes the credit for all its pixel rows
when its first block is chosen for copy, and a block of a block row without
credit is not chosen. The reservation is registered on its way to the chunk
counter, so the choice is made against the credit less the reservation still
in that register. Sample rows take their credit when they are written, and
every chunk returns its credit when the drain frees it. The sequencer takes a
sample row's credit against the counter alone, so while a live tile has
sample rows (a scratch pass, or a last pass with depth store) a reservation
must leave two chunks, which also hold the depth rows of a tile with depth
store. With depth store the fourth block row of RGBA8 or RGB565, and every
block row after the first of RGBA16F, can wait for freed chunks. The flag
falls a clock after the last such tile completes, and a tile completes only
when the sequencer has finished every row of its blocks, so no row that
takes credit at the sequencer is left when the two chunks are given up.
In a last pass without depth store no row takes credit at the sequencer, and
the block rows of one tile can hold every chunk (four block rows of RGBA8,
two of RGBA16F). A sample row's credit taken while a
reservation is on its way can leave the credit below zero by one row's cost,
and both then wait until freed chunks restore it. The sequencer waits only for
sample-row credit and for a free aligned pair, both of which the drain
returns without waiting for the copy.

A block that has left the tile buffer is not yet in memory. The loads of a
pass start only once the previous pass of the frame has been released, and a
pass is released only when its last tile has been copied, the store buffer
holds none of its rows and every write response of it has arrived. A load
therefore never overtakes a store of its tile, whether that store is still
in the store buffer or in flight, and frame done follows the last write
response.

In the last pass of a frame wb box-resolves the samples and writes pixels to
the color surface. In every other pass it stores the color and depth and
stencil samples to scratch multisample surfaces, even at one sample, and the
next pass of the frame loads them back. The first pass starts from the clear
values. Every load and store is clipped to the render-target rectangle, and
the clipped range of a tile is checked against the render-target window
before its first burst. A tile that fails the check is never started.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Ports
   * - clip side queue
     - 64 × 145 bits
     - one read, one write
   * - clip result queue
     - 64 × 67 bits
     - one read, one write
   * - clip coordinate delay
     - 32 × 96 bits, x, y and z during the reciprocal
     - one read, one write
   * - clip polygon buffer
     - 3 copies of 2 banks × 16 × 192 bits, one copy per read port
     - one read, one write
   * - clip distance table
     - 2 copies of 7 planes × 16 × 32 bits, one per edge endpoint
     - one read, one write
   * - coarse mask
     - 2 × (2048/``TILE_SIZE``)² × ``PASS_PRIMS``/64 bits, one row per block
     - one port
   * - WCB data
     - 64 × 512 bits
     - one read, one write
   * - setup record beats
     - 32 × 256 bits, with three head entries in flops
     - one read, one write
   * - setup slope delay
     - 32 × 64 bits, the depth slope numerators during the reciprocal
     - one read, one write
   * - record cache
     - 2 copies of 64 × 256 bits, one per lookup
     - one read, one write
   * - state cache
     - 2 copies of 16 × 192 bits, one per lookup
     - one read, one write
   * - depth and stencil tile
     - 2 × 32x32 pixels × 4 samples × 32 bits
     - one read, one write, per-sample mask
   * - color tile
     - 2 × 32x32 pixels × 4 samples × 64 bits, per bank one RAM per set
       (one RAM with 16x16 tiles)
     - one read, one write, per-sample mask
   * - wb staging
     - 4 quad rows, as 4 RAMs of 4 color quads and 4 of 4 depth/stencil quads
     - one read, one write
   * - wb beat side queue
     - 16 × 276 bits
     - one read, one write
   * - wb store buffer
     - 4 KB, 128 beats of 256 bits in 32 chunks of four beats
     - one read, one write, byte mask
   * - order context
     - 512 quad contexts in two banks
     - one read, one write per bank
   * - order color
     - 512 shaded quads in two banks
     - one read, one write per bank
   * - order lists
     - per bank, a tail table of one entry per position (256 × 8 bits) and
       next and position tables of one entry per tag (256 × 8 bits each)
     - one read, one write

Every array is instantiated through the RAM wrappers, ``chd_ram_1p`` for one
port and ``chd_ram_1r1w`` for a read and a write in one clock. Arrays that
the two quads of a clock use are split into two banks by quad position
parity, so the two never meet in one bank. With ``CHD_ASAP7_MACROS`` defined,
as in synthesis, each wrapper chooses between macros and flip-flops by the
size of its array:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros
     - Flip-flops
   * - ``chd_ram_1p``
     - fakeram7, above 4,096 bits
     - up to 4,096 bits
   * - ``chd_ram_1r1w``
     - fakeregfile, from 2,048 bits
     - below 2,048 bits, or where the caller clears ``ALLOW_MACROS``

A one-port array of up to 4,096 bits stays in flip-flops because the flow
accepts it and a macro would cost more area in its halo than it saves. wb's
staging RAMs, of 4,096 and 2,048 bits in four entries, are kept in flip-flops
by their caller, because as macros they would leave 28 of 32 rows empty and
the staging read address, decided late in the store sequencer's clock, would
reach 140 macros. Without
``CHD_ASAP7_MACROS`` both wrappers hold every array in flip-flops.

Flow control and ordering
-------------------------

Every unit boundary is a valid/ready handshake with a registered ready, in
most places that of a skid buffer, so no ready signal passes combinationally
from one unit to another. Order is kept
in three places:

* primitive IDs are assigned in submission order;
* the iterators yield the IDs of each tile in ascending order, so rast, the
  early zs test and the issue in order see the primitives of a tile in ID
  order;
* order retires overlapping quads in issue order.

The AXI masters route responses to the requesting unit by ID, and the memory
may reorder responses between IDs. A read of an address with a write
outstanding waits for the write response.

Faults and abort
----------------

.. list-table::
   :header-rows: 1

   * - Fault
     - Detected by
   * - illegal opcode, packet past the tail, state out of range
     - cmd
   * - stream framing (``TLAST`` off the counted beat)
     - clip
   * - pass region outside the bin window, checked when the pass starts
     - setup
   * - tile outside the render-target window, checked when wb takes the tile
     - wb
   * - SLVERR or DECERR on a read or write
     - the unit that issued the burst: cmd, setup, mask, pfetch or wb
   * - shader response with a tag that is not outstanding
     - order
   * - shader time limit reached during an abort
     - order
   * - no progress in any unit for the watchdog period
     - cmd

The record writes of setup and the fine-segment writes and fills of mask are
also checked against the bin window, but these checks never fail, as
described below. pfetch makes no window check, because it reads only the
pass region that was checked when the pass started.

NaN and infinite vertices, zero-area triangles and primitives that are
culled or clipped away are counted and are not faults.

A unit that detects a fault reports the code, pass, primitive ID and address
to cmd. cmd adds the context register, logs the record in a fault FIFO of
eight records with a count of records lost, and asserts abort. On abort every
unit stops starting work and discards queued work. Issued AXI bursts
complete, and outstanding reads and writes are waited for. The back end's
abort ends as soon as it is quiet, inside the front end's abort, so its
end-of-abort clean-up of the tile slots runs before the block reads idle.
Both pass buffers are then freed, once no burst is outstanding on either
master, and only after that does cmd end the abort.

Reports travel to cmd one per clock through three fault-report arbiters
(``chd_fault_arb``): one in wb over its window check, write responses and
tile loads, one in the back end over wb, pfetch and order, and one in the
front end over clip's framing fault, setup, mask's fine-segment writes, mask's
fine-segment reads and the back end. Each source has its own queue, so reports
raised in the same cycle are all kept, and the arbiter serves the queues in
turn. No source merges two report streams through one register. A unit whose
report register takes two streams keeps the one that is not sent in a small
queue of its own. The window checks of setup's record writer and mask's eviction
and fill paths share a report register with their bus errors. They never fail
in the block, because the bin window and the pass bases cannot be written
while a pass holds work and the region was checked when the pass started, so
the two never meet. In setup, a record-write report that meets a pass-start
bin-window report waits in a two-entry queue, and later record-write reports
follow it in order. In cmd, a ring-read error that meets a decode fault waits
in a two-entry queue in the same way. One pass-start or decode fault can be
raised in an abort, so neither queue fills. A record leaves an arbiter only
after a cycle in which the next arbiter had room for it.

No queue refuses a report. The ready of a queue falls while its free entries
are no more than the reports that its source can still push after seeing the
ready low (the slack), and the source then waits. Between wb, the back end and
the front end the slack is one record, the one that a registered output may
already be sending.

.. list-table::
   :header-rows: 1

   * - Source
     - Waits by
     - Entries
     - Slack
   * - wb window check
     - taking no new tile
     - 4
     - 1
   * - wb write responses
     - holding ``bready`` low
     - 4
     - 1
   * - wb tile loads
     - holding ``rready`` low
     - 4
     - 1
   * - wb, in the back end
     - sending no record
     - 4
     - 1
   * - pfetch
     - holding its read-data skid
     - 4
     - 1
   * - order
     - stopping its bank queues, which hold the shader responses
     - 4
     - 1
   * - clip framing
     - staying pending
     - 2
     - 1
   * - setup
     - holding ``bready`` of the record writes low
     - 16
     - 10
   * - mask writes
     - holding ``bready`` of the fine segments low
     - 16
     - 10
   * - mask reads
     - holding ``rready`` of the fine segments low
     - 16
     - 10
   * - back end, in the front end
     - sending no record
     - 4
     - 1

The slack of setup and of the two mask sources is larger for two reasons. A
response reaches their report three clocks after it is taken, so three more
reports can follow the ready. Their window faults (a record burst or fine segment outside the bin
window, and the bin-window check of a pass) are not held, and they stop only
when the abort reaches the unit. The first report of an abort enters a
front-end queue no more than three clocks after the event that raised it, it
is logged two clocks later and the abort is asserted on the next clock. Setup
and mask take the abort through a register, so they act on it a clock after
that.
A unit that raises a report every clock from three clocks before that first
entry until the abort arrives pushes at most seven reports, one a clock, so
3 + 7 = 10.
A record-write report that waits behind setup's pass-start report adds one
more at most, which the 16 entries hold.
Every report therefore reaches the log, which counts it in FAULT_STATUS lost
only when it finds eight records held.

The arbiters keep the order of each source. Between sources the order of the
log is free, so reports of two sources raised within a few clocks of each
other may be logged in either order, because each waits in its own queue and
the queues are served in turn. The faults that software must see in ring order
never meet in the queues, as the next paragraph shows.

cmd decodes ahead of the vertex stream, so a packet fault found by decode is
held until clip and setup have finished every packet and beat ahead of it,
and clip holds a framing fault until setup has taken the primitives assembled
before the failing beat. Records of the command stream therefore reach the
log in ring order and name the pass that setup holds at that point. The
state words return to their reset values at the fault clear: cmd sends a
SET_STATE token of every word, with its reset value, ahead of the first packet
after the abort, and setup's pass counter restarts at 0.

In the last pass of a frame, a tile whose resolve store has started retires
its quads and completes the store, so no render-target tile is left
half-written. A store starts when the drain takes the tile's first burst
before the abort. Such a tile goes on copying its blocks as they retire,
including the blocks that lie outside the render target, and the drain
issues every one of its bursts, color and depth. Every other tile is dropped
unwritten: its quads are waited for and discarded, the sequencer drops its
staged rows, and the drain drops its bursts and frees their chunks. The
sequencer drops rows from the second clock of the abort, to keep the abort
off its path into the chunk credit, and a row it writes in the first clock
is dropped by the drain with the rest of its tile. The back end's abort
clears the tile slots in the cycle it ends, so no block is prepared, loaded
or copied in that cycle. Chunks that a dropped tile held for a block row it
had not finished, and their credit, are freed in the next cycle, from a
register for the same reason. The store is quiet by then and the slots are
empty, so no chunk is taken or reserved in between. Because tiles are copied
and drained in order, at most one started tile still has bursts to issue.
A store to a scratch multisample surface stops at a burst boundary, because
the aborted frame is abandoned. Loads keep at most 16 bursts (128 beats)
outstanding, which drain in about 300 cycles at a read latency of 100. Every load read that has been issued has all of its data
taken before wb reports quiet, abort or not, because the bus cannot cancel a
read and a beat left on the shared read channel would hold pfetch's data
behind it. During the abort the data is taken and dropped.

order waits for the responses of the quads it has issued for at most the
shader time limit of 256 cycles after abort. After that, each quad without a
response is retired with no coverage, so the lists drain. Its tag stays out
of use until its response arrives, which then only frees the tag, or until
reset. During an abort order reports quiet only once every response it has
taken is through its banks. Outside an abort it waits only for refused
responses, so a late response of this kind leaves the block idle.

From abort until software clears the fault, clip accepts and discards every
vertex beat. Software must stop and drain the vertex source before it clears
the fault. When every unit reports quiet, cmd sets the fault status, raises
the interrupt and goes idle. Software restarts the block by clearing the
fault and writing the ring pointers, and the first draw after a restart opens
a new frame. An abort never writes outside a window.

The started tile sets the length of the abort, because every other unit
only drops its work, and so decides whether the block is idle within the
2,000 cycles of Interface, Abort.
The longest store is an RGBA16F tile at 4x with depth store: 256 resolve
beats and 512 depth-sample beats (32x32 pixels of four 4-byte samples), 768
beats in all. How soon it can go out depends on how the tile's quads retire.

With a dead shader the tile's quads retire after the time limit, with no
coverage, and the store follows:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - shader time limit
     - 256
   * - retire with no coverage, up to 512 quads at two per clock
     - 256
   * - store of the started tile, 768 beats behind at most 44 beats of
       bursts already taken, at 75% write acceptance
     - 1,083
   * - total, before pipeline and memory latency
     - 1,595

With a live shader the quads retire with coverage, at the rate at which
blend takes them. blend takes eight blended samples per clock, so a covered
4x quad of a blended draw needs two clocks at best. order retires quads as
they become ready, not in block order, so the last block of block row 0 can
be the last block of the tile to retire. With depth store an RGBA16F block
row holds 16 of the 32 chunks and two more stay in reserve, so only one
block row is open at a time, and no block of rows 1 to 3 is copied before
the last block of row 0. Those rows are then stored after the retire:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - retire with coverage, 512 blended 4x quads at two clocks each
     - 1,024
   * - store after the last retire at 75% write acceptance: the color of
       row 0 (64 beats), the depth rows of its last block (32 beats) and
       rows 1 to 3 (3 × (64 + 128) beats), 672 beats
     - 896
   * - total, before pipeline and memory latency
     - 1,920

The second path leaves 80 cycles for the pipeline and the latency of the
last write response, which is why Interface, Abort gives the bound only for a
memory of 60-cycle latency at 75% acceptance. ``store_prep_random_4`` of
``make test-full`` runs at 70% write acceptance and a write latency of 143
cycles, and its abort ends 1,646 cycles after the fault.

The interrupt is a level output of the enabled status bits: frame done,
fault and ring empty.

Reset
-----

The single reset clears all control state. While it is asserted every valid
and ready output is low and no port accepts a transfer. The readies come
from registers. The AXI4-Lite readies rise on the first rising edge after
reset, so an access presented in the first cycle after reset is accepted on
the second. The other readies follow their own rules from then on (the
vertex stream's waits for an open draw).

Timing budget
-------------

At 575 MHz the cycle is 1.74 ns. At the ASAP7 slow corner a 32-bit add takes
1.1 ns and a 16x16 multiply 1.5 ns, and a pipeline stage holds at most one
of them. Products wider than 16 bits and FP32 operations are split over
stages. Each side of a unit boundary has half of the cycle (870 ps), so an
add never sits next to a unit port, and no path runs from an input of a unit
to an output of the same unit. The following functions are each split over at least two stages with
forwarding between them:

* the WCB lookup;
* the 64-bit priority encoder;
* the tag allocation of order;
* the list update of order.

The forwarding paths that the list update needs are given in Protocol
models, together with the model that checks them.
