Chinde-TBR interface specification
==================================

Chinde-TBR takes clip-space vertices on a stream, bins them into per-tile
primitive bitmasks in memory, and renders the binned passes tile by tile into
a render target in memory. Software drives it through a command ring in
memory and a small register file. This document defines everything that can
be seen at the ports and in memory, and the arithmetic that the reference
model matches bit for bit. Names of constants are those of the include files
``rtl/include/chd_params.vh`` and ``rtl/include/chd_defs.vh``.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - ``TILE_SIZE``
     - 16, 32
     - 32
     - tile edge in pixels
   * - ``PASS_PRIMS``
     - 512, 1024, 2048
     - 2048
     - primitive IDs per bin pass
   * - ``SAMPLES``
     - 1, 4
     - 4
     - samples per pixel
   * - ``QUADS_PER_CLOCK``
     - 1, 2
     - 2
     - shader lanes and raster quads per clock

The render target is at most 2048x2048 pixels in every build. Tiles per axis
are ``2048 / TILE_SIZE``. Tiles are grouped in mask blocks of 4x2 tiles, so a
build has ``BLOCKS = (2048/TILE_SIZE)^2 / 8`` blocks, 512 in the default
build. Primitive IDs of a pass are grouped in ``GROUPS = PASS_PRIMS / 64``
groups of 64.

Clock and reset
---------------

The block has one clock ``clk`` and one active-low asynchronous reset
``rst_n``. The reset clears all control state: the registers return to their
reset values, every state word holds its reset value, both pass buffers are
free, every queue is empty, the fault log is empty and no fault is active.
While ``rst_n`` is low every valid and ready output is low, ``irq`` is low,
and no port accepts a transfer. ``rst_n`` may be asserted at any time,
including in the middle of AXI bursts, and must be released synchronously to
``clk``, for example through ``chd_reset_sync``, which asserts its output at
once and releases it on the second rising edge of ``clk``. The memory and
the shader are expected to be reset with the block, so no response to a
request issued before the reset arrives after it.

Apart from the clear when ``rst_n`` falls, no output of the block depends on
an input in the same cycle, and the release of ``rst_n`` changes no output
before the next rising edge. Every valid and ready output comes from a
register that the reset clears, so each ready is also low in the first cycle after reset and can rise
on the first rising edge with ``rst_n`` high. A source may present a transfer
in the first cycle after reset (an AXI4-Lite access or a stream beat), and the
transfer then completes on a later edge under the usual handshake.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals
     - Notes
   * - clock, reset
     - ``clk``, ``rst_n``
     - single domain
   * - vertex stream (in)
     - ``vs_tvalid``, ``vs_tready``, ``vs_tdata[127:0]``, ``vs_tuser[0]``,
       ``vs_tlast``
     - AXI4-Stream, x, y, z, w FP32 in bits [31:0], [63:32], [95:64],
       [127:96]
   * - shader request (out)
     - per lane ``shreq_valid``, ``shreq_ready``, ``shreq_tag[8:0]``,
       ``shreq_x[10:0]``, ``shreq_y[10:0]``, ``shreq_coverage[15:0]``,
       ``shreq_bary[255:0]``, ``shreq_prim[10:0]``, ``shreq_pass[7:0]``
     - ``QUADS_PER_CLOCK`` lanes, vectors concatenated lane 0 lowest
   * - shader response (in)
     - per lane ``shrsp_valid``, ``shrsp_ready``, ``shrsp_tag[8:0]``,
       ``shrsp_color[255:0]``, ``shrsp_kill[3:0]``, ``shrsp_depth[95:0]``
     - same lane packing
   * - register slave
     - ``s_axil_*``: ``awvalid``, ``awready``, ``awaddr[11:0]``, ``wvalid``,
       ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``, ``bready``,
       ``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[11:0]``,
       ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``
     - AXI4-Lite, 32-bit
   * - front-end master
     - ``m_fe_*``: AXI4 AW, W, B, AR, R channels
     - 32-bit address, 256-bit data, 4-bit ID
   * - back-end master
     - ``m_be_*``: AXI4 AW, W, B, AR, R channels
     - as the front-end master
   * - interrupt
     - ``irq``
     - level, active high

The AXI4 master channel signals are ``awvalid``, ``awready``, ``awid``,
``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``wvalid``, ``wready``,
``wdata``, ``wstrb``, ``wlast``, ``bvalid``, ``bready``, ``bid``, ``bresp``,
``arvalid``, ``arready``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp`` and
``rlast``. Every other AXI4 signal takes its default value and is not a port.

AXI4 masters
~~~~~~~~~~~~

Both masters issue INCR bursts of 32-byte beats (``awsize`` = ``arsize`` =
5) of 1 to 16 beats, aligned to 32 bytes, never crossing a 4 KB boundary.
Record, state-record, ring and load beats are whole. Fine-segment writes
strobe whole 8-byte words, resolve writes whole pixels and sample-surface
writes whole samples. The top two
bits of the ID name the requester and the memory may reorder responses of
different IDs. Responses of one ID return in request order.

.. list-table::
   :header-rows: 1

   * - Master
     - ID[3:2]
     - Requester
     - Traffic
   * - front end
     - 0
     - cmd
     - ring reads
   * - front end
     - 1
     - setup
     - record and state-record writes
   * - front end
     - 2
     - mask
     - fine-segment writes and fill reads
   * - back end
     - 0
     - pfetch
     - fine-word and record reads
   * - back end
     - 1
     - wb
     - tile loads and stores

A read of an address that has a write of the same master outstanding is not
issued until that write's response has arrived. A tile store burst is not
issued over a byte that a tile load still has to read. Traffic of the two
masters never overlaps in memory while software keeps the pass regions and
the surfaces apart, and the order between the masters is then free. A
response with ``SLVERR`` or ``DECERR`` is a bus fault.

Two passes can write one address of a surface: the resolve stores of
back-to-back frames on one target, or the sample stores of two passes. A
later pass's store of a tile reaches memory after the earlier pass's store of
the same tile, so the surface always ends with the later pass's data. The
back end issues every tile store with one ID, so the slave's in-order
completion of that ID keeps this order once the bursts are issued.

Vertex stream
~~~~~~~~~~~~~

Each beat carries one vertex or, with ``vs_tuser[0]`` set, a restart that
carries no vertex. ``vs_tlast`` marks the last beat of a draw. The beats of a
draw are exactly the count given in its DRAW packet, restart beats included,
and the stream must present the draws in ring order. A draw whose
``vs_tlast`` is seen on any other beat than its counted last beat is a
framing fault. After a framing fault the rest of that draw, the failing
beat included, is discarded through its ``vs_tlast``. The stream is only read
while a draw is open in clip, so a stream that runs ahead of the ring is held
back by ``vs_tready``.

Shader interface
~~~~~~~~~~~~~~~~

The block sends each quad that needs shading as one request on a lane.
On each lane requests follow the tiles in rendering order and, within a tile,
ascending primitive ID. The order between lanes is free. Requests and
responses are independent valid/ready channels per lane. The
shader must answer every request exactly once, on any lane, in any order,
with the request's tag. A tag is outstanding from the cycle after its request
is accepted until its first accepted response. A response whose tag is not
outstanding (never issued, already answered, or freed) is a fault and is
dropped. Of two responses with one outstanding tag accepted in the same
cycle, the one on lane 0 is the first. A tag is reused only after its quad has retired and its response
has arrived. The shader is reset with the block, so no response to a
request made before a reset arrives after it, and ``shrsp_ready`` may stay
low in the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 9
     - quad tag, 0 to 511
   * - ``x``, ``y``
     - 11 each
     - pixel coordinates of the quad's top-left pixel, both even
   * - ``coverage``
     - 16
     - bit ``4*p + s`` is sample ``s`` of pixel ``p``; pixels are
       ``p0 = (x, y)``, ``p1 = (x+1, y)``, ``p2 = (x, y+1)``,
       ``p3 = (x+1, y+1)``; at one sample only bits ``4*p`` are used
   * - ``bary``
     - 256
     - per pixel ``p``, FP32 ``b1`` at bits ``[64p +: 32]`` and ``b2`` at
       ``[64p+32 +: 32]``
   * - ``prim``
     - 11
     - primitive ID in the pass
   * - ``pass``
     - 8
     - pass number, counted modulo 256 from reset or the last fault clear
   * - ``color``
     - 256
     - per pixel ``p``, FP16 R, G, B, A at ``[64p +: 16]`` upward
   * - ``kill``
     - 4
     - pixel ``p`` discarded when bit ``p`` is set and the draw state has
       shader discard
   * - ``depth``
     - 96
     - per pixel ``p``, unorm24 depth at ``[24p +: 24]``, used when the draw
       state has shader depth

The shader reads the source record of ``(pass, prim)`` from memory to find
the source primitive and interpolate its attributes. The pass region of a
quad is not reused before every quad of the pass has been answered.

Register map
------------

Registers are 32 bits wide at the byte offsets below. Writes with a partial
``wstrb`` update the selected bytes. Reads of unmapped offsets return zero
with ``OKAY``. Writes to unmapped offsets and to RO registers are ignored and
answered with ``OKAY``. Registers marked RW are
written only while the block is idle (status ``idle`` set) except CONTROL,
IRQ_STATUS, IRQ_ENABLE, RING_TAIL and FAULT_POP. A write to a locked register
is ignored and answered with ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43484454
     - block identification
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] TILE_SIZE, [11:8] log2(PASS_PRIMS/512), [15:12] SAMPLES,
       [19:16] QUADS_PER_CLOCK
   * - 0x008
     - CONTROL
     - RW
     - 0
     - [0] enable: fetch from the ring; [1] fault clear, write 1, reads 0.
       A fault clear written before STATUS ``fault`` is set is ignored.
   * - 0x00C
     - STATUS
     - RO
     - 0x2
     - [0] busy, [1] idle, [2] fault, [3] error, [4] draining
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] frame done, [1] fault, [2] ring empty
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits; ``irq`` = OR of IRQ_STATUS AND IRQ_ENABLE
   * - 0x020
     - RING_BASE
     - RW
     - 0
     - byte address, bits [4:0] read as zero
   * - 0x024
     - RING_SIZE
     - RW
     - 0
     - bytes, multiple of 32, 32 to 2^24
   * - 0x028
     - RING_HEAD
     - RW
     - 0
     - byte offset of the next packet, multiple of 4, below RING_SIZE
   * - 0x02C
     - RING_TAIL
     - RW
     - 0
     - byte offset after the last packet, multiple of 4, below RING_SIZE
   * - 0x030
     - PASS_BASE0
     - RW
     - 0
     - pass region of buffer 0, bits [11:0] read as zero
   * - 0x034
     - PASS_BASE1
     - RW
     - 0
     - pass region of buffer 1, bits [11:0] read as zero
   * - 0x038
     - BIN_WIN_BASE
     - RW
     - 0
     - first byte of the bin window
   * - 0x03C
     - BIN_WIN_LIMIT
     - RW
     - 0
     - first byte past the bin window
   * - 0x040
     - RT_WIN_BASE
     - RW
     - 0
     - first byte of the render-target window
   * - 0x044
     - RT_WIN_LIMIT
     - RW
     - 0
     - first byte past the render-target window
   * - 0x048
     - CONTEXT
     - RW
     - 0
     - software's context number, copied into fault records
   * - 0x04C
     - FRAME_COUNT
     - RO
     - 0
     - frames completed
   * - 0x050
     - WATCHDOG
     - RW
     - 0x10000
     - watchdog period in clocks, 0 disables
   * - 0x060
     - FAULT_STATUS
     - RO
     - 0
     - [3:0] records held, [15:8] records lost, saturating at 255
   * - 0x064
     - FAULT_CODE
     - RO
     - 0
     - oldest record: [7:0] code, [15:8] pass
   * - 0x068
     - FAULT_CONTEXT
     - RO
     - 0
     - oldest record: context
   * - 0x06C
     - FAULT_PRIM
     - RO
     - 0
     - oldest record: [15:0] primitive ID, 0xFFFF when none
   * - 0x070
     - FAULT_ADDR
     - RO
     - 0
     - oldest record: address, zero when none
   * - 0x074
     - FAULT_POP
     - WO
     - 0
     - write any value to drop the oldest record
   * - 0x080
     - CNT_PRIMS
     - RO
     - 0
     - primitives given an ID
   * - 0x084
     - CNT_NAN
     - RO
     - 0
     - primitives dropped for NaN or infinity
   * - 0x088
     - CNT_CULLED
     - RO
     - 0
     - primitives culled wholly outside a plane
   * - 0x08C
     - CNT_CLIPPED
     - RO
     - 0
     - primitives sent to the clipper
   * - 0x090
     - CNT_ZERO_AREA
     - RO
     - 0
     - triangles of zero area
   * - 0x094
     - CNT_FACE
     - RO
     - 0
     - triangles face-culled
   * - 0x098
     - CNT_OFF_TARGET
     - RO
     - 0
     - triangles whose box misses the render target
   * - 0x09C
     - CNT_PASSES
     - RO
     - 0
     - passes binned

Counters wrap at 2^32 and are cleared by reset only.

The register forces the alignment of the ring and the pass regions: bits
[4:0] of RING_BASE and RING_SIZE, bits [1:0] of RING_HEAD and RING_TAIL and
bits [11:0] of PASS_BASE0 and PASS_BASE1 are dropped when written and read
as zero. RING_SIZE keeps bits [24:5], and RING_HEAD and RING_TAIL keep bits
[23:2]. Software cannot break these rules, because a value written without
the alignment is taken with its low bits cleared.

RING_HEAD is written only while the block is idle and CONTROL.enable is
clear. With fetching enabled, a new head would open the ring between it and
the old RING_TAIL before software had written the new tail, so such a write
is ignored and answered with ``SLVERR`` even when the block is idle.
Software clears CONTROL.enable, then writes RING_HEAD, RING_TAIL and
CONTROL.enable.

Status bits: ``busy`` is set while any unit holds work. ``idle`` is set when
the ring is empty or fetching is disabled, and no unit holds work or has a
request outstanding. ``fault`` is set from the end of an abort until software
clears it. ``error`` marks a stop without a fault record and is not used by
a complete build. ``draining`` is set while clip discards stream beats,
which is after a framing fault and from the start of an abort until the fault
clear. Discarding beats does not set ``busy``.

Watchdog. Progress is a transfer between units. The decoding of a ring dword
and every clock in which the clipper works on a polygon also count as
progress, so a long NOP or a clipped primitive does not expire the count.
While the block is busy and no fault is active, a watchdog fault is raised
when WATCHDOG clocks pass without progress. The units can still pass work to
each other after the ports have stopped, and each such transfer restarts the
count. When none follows the last transfer at a port, the fault is logged,
and the abort has begun, within WATCHDOG + 16 clocks of that transfer.

Interrupts. ``frame done`` is set when the last pass of a frame has every
tile stored and its write responses received. ``fault`` is set when an abort
has finished and the block is idle. ``ring empty`` is set once each time
RING_HEAD reaches RING_TAIL and every unit is idle. A write of IRQ_STATUS
clears the events raised before it takes effect, which is between its
handshake and its response.

Command ring
------------

The ring is RING_SIZE bytes at RING_BASE. While CONTROL.enable is set and
RING_HEAD differs from RING_TAIL, cmd reads the ring from RING_HEAD, wrapping
from RING_SIZE to 0, and advances RING_HEAD past each packet it has decoded.
Software submits work by writing packets and then RING_TAIL. RING_TAIL must
be written at a packet boundary. A packet whose dwords extend past RING_TAIL
is a fault. Every packet starts with a header dword whose bits [7:0] are the
opcode.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Packet
     - Header fields
     - Payload
   * - 0x00
     - NOP
     - [23:8] payload dwords, [31:24] zero
     - ignored dwords
   * - 0x01
     - SET_STATE
     - [15:8] first state word, [23:16] count N (1 to 22), [31:24] zero
     - N state words
   * - 0x02
     - DRAW
     - [10:8] topology, [31:11] zero
     - one dword: stream beats of the draw, 1 to 2^24 - 1
   * - 0x03
     - END_FRAME
     - [31:8] zero
     - none

Any other opcode, or a reserved header field that is not zero, is an illegal
opcode fault. A SET_STATE with a count of 0 or whose words run past word
21, a DRAW with an illegal topology or beat count, and a state word with a
value outside its range below are state-range faults. A bad SET_STATE count
and a bad topology are raised at the header, and a bad beat count at the
DRAW's payload dword. Topologies: 0 triangle list, 1 triangle
strip, 2 triangle fan, 3 point list, 4 line list, 5 line strip.

State words
~~~~~~~~~~~

Every state word except POINT_SIZE resets to zero, and a fault clear returns
every state word to its reset value as well. Reserved bits must be zero. A SET_STATE
applies its words in order, so the words before an out-of-range word keep
their new values. RT_COLOR_PITCH is checked when it is written, against the
RT_SIZE and RT_FORMAT words held at that moment. The draw state words take effect for the draws
that follow them in the ring. The render-target words (12 to 21) are latched
at the first DRAW or END_FRAME of a frame and a later change takes effect in
the next frame.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Fields and range
   * - 0
     - RASTER
     - [1:0] cull: 0 none, 1 front, 2 back; [2] front face is negative area
   * - 1
     - DEPTH
     - [2:0] depth function, [3] depth test enable, [4] depth write enable,
       [5] shader discard, [6] shader depth
   * - 2
     - STENCIL
     - [0] enable, [3:1] function, [11:4] reference, [19:12] read mask,
       [27:20] write mask
   * - 3
     - STENCIL_OPS
     - [2:0] stencil fail, [5:3] depth fail, [8:6] depth pass
   * - 4
     - BLEND
     - [0] enable, [3:1] color equation, [6:4] alpha equation, [10:7] source
       color factor, [14:11] destination color factor, [18:15] source alpha
       factor, [22:19] destination alpha factor, [23] write R, [24] G,
       [25] B, [26] A; equations 0 to 4, factors 0 to 14
   * - 5, 6
     - BLEND_CONST_RG, _BA
     - FP16 constant color, R in [15:0] of word 5, G [31:16], B and A in
       word 6; not NaN or infinite
   * - 7
     - POINT_SIZE
     - [15:0] point size and [31:16] line width, each unsigned with 8
       fraction bits and 0x0100 to 0x4000; a line width of zero draws lines
       one pixel wide; resets to 0x00000100
   * - 8 to 11
     - VP_SCALE_X, VP_OFFSET_X, VP_SCALE_Y, VP_OFFSET_Y
     - FP32, finite
   * - 12
     - RT_SIZE
     - [10:0] width - 1, [26:16] height - 1
   * - 13
     - RT_FORMAT
     - [1:0] 0 RGBA8, 1 RGB565, 2 RGBA16F; [2] depth store enable
   * - 14
     - RT_COLOR_BASE
     - byte address, [5:0] zero
   * - 15
     - RT_COLOR_PITCH
     - bytes per row, multiple of 32, at least width times bytes per pixel,
       below 2^16
   * - 16
     - RT_DEPTH_BASE
     - depth store surface, [5:0] zero
   * - 17
     - SCRATCH_COLOR_BASE
     - scratch color sample surface, [5:0] zero
   * - 18
     - SCRATCH_DEPTH_BASE
     - scratch depth/stencil sample surface, [5:0] zero
   * - 19, 20
     - CLEAR_COLOR_RG, _BA
     - FP16 clear color, packed as words 5 and 6
   * - 21
     - CLEAR_DEPTH
     - [23:0] depth, [31:24] stencil

Depth and stencil functions follow ``CMP_*`` (never, less, equal, less or
equal, greater, not equal, greater or equal, always), stencil operations
``SOP_*``, blend equations ``BEQ_*`` and factors ``BF_*`` of the include
file. A comparison ``f(a, b)`` compares the incoming value ``a`` with the
stored value ``b``.

Frames and passes
-----------------

A frame is the work between two END_FRAME packets. Its first DRAW or its
END_FRAME latches the render-target state. Every accepted primitive gets the
next primitive ID of the current pass. A pass ends when a primitive needs an
ID and the pass already holds PASS_PRIMS primitives, when it needs a state
index and 256 are in use, or at END_FRAME. The pass that ends at END_FRAME is
the last pass of the frame and may hold no primitive. The pass after it, and
the first pass after reset or after a fault is cleared, is the first pass of
a frame. A strip or fan in progress continues in the next pass with its
assembly state intact. Passes use pass buffer 0 and 1 alternately, starting
with buffer 0 after reset and after a fault. The first pass after reset or
after a fault clear takes pass number 0, and every later pass takes the next
number modulo 256, including a pass that is aborted or fails its bin-window
check.

Each pass region starts at PASS_BASE0 or PASS_BASE1 and holds, in bytes from
the base:

.. list-table::
   :header-rows: 1

   * - Offset
     - Content
   * - ``64 * id``
     - setup record of primitive ``id`` (two 32-byte beats)
   * - ``PASS_PRIMS * 64 + 32 * i``
     - state record ``i``
   * - ``PASS_PRIMS * 64 + 8192 + 64 * (g * BLOCKS + b)``
     - fine segment of group ``g`` and block ``b``

The region is ``PASS_PRIMS * 64 + 8192 + GROUPS * BLOCKS * 64`` bytes long,
1,187,840 bytes in the default build. It must lie inside the bin window
``[BIN_WIN_BASE, BIN_WIN_LIMIT)``. It is checked when the pass starts, and a
pass whose region fails the check raises a bin-window fault before any write.

State records
~~~~~~~~~~~~~

Before the record of a primitive, setup writes a state record and takes the
next state index when no state record has yet been written in the pass, or
when a SET_STATE has written any of words 1 to 6 since the last state record
was written. The 256-bit record packs the draw state words as below and
holds zero elsewhere.

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - [6:0]
     - DEPTH [6:0]
   * - [34:7]
     - STENCIL [27:0]
   * - [43:35]
     - STENCIL_OPS [8:0]
   * - [70:44]
     - BLEND [26:0]
   * - [159:128]
     - BLEND_CONST_RG
   * - [191:160]
     - BLEND_CONST_BA

Setup record
~~~~~~~~~~~~

Beat 0 is read by the block. Beat 1, the source record, is read by the shader
only.

.. list-table::
   :header-rows: 1

   * - Beat 0 bits
     - Field
   * - [20:0], [41:21]
     - X0, Y0, 21-bit signed, 8 fraction bits
   * - [62:42], [83:63]
     - X1, Y1
   * - [104:84], [125:105]
     - X2, Y2
   * - [149:126]
     - Z0, unorm24 depth at vertex 0
   * - [181:150]
     - dz/dx, FP32, depth units per 1/256 pixel
   * - [213:182]
     - dz/dy, FP32
   * - [245:214]
     - reciprocal of the signed doubled area, FP32; its sign is the face
   * - [253:246]
     - state index
   * - [255:254]
     - zero

.. list-table::
   :header-rows: 1

   * - Beat 1 bits
     - Field
   * - [23:0]
     - index of the primitive in its draw, counting every primitive assembled
       from the draw from 0, dropped ones included
   * - [31:24]
     - index of the draw in its frame, modulo 256
   * - [63:32], [95:64], [127:96]
     - clip-space w of corners 0, 1 and 2, FP32
   * - ``[128 + 42k +: 21]``
     - weight of source vertex 1 at corner ``k``, unsigned, 20 fraction bits
   * - ``[149 + 42k +: 21]``
     - weight of source vertex 2 at corner ``k``
   * - [255:254]
     - zero

For a triangle drawn without clipping, corner ``k`` is source vertex ``k``, so
the weights are (0, 0), (1, 0) and (0, 1). The source vertices of a strip
triangle are taken in the order given under primitive assembly, and the
corners of points and lines are given under Points and lines.

Fine segments and coarse words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tile ``(tx, ty)`` lies in block ``b = (ty / 2) * BLOCKS_X + tx / 4`` at
position ``k = (ty % 2) * 4 + tx % 4``, where ``BLOCKS_X = 2048 / TILE_SIZE /
4``. Its fine word for group ``g`` is the 64-bit word ``k`` of segment
``(g, b)``, little-endian, and bit ``j`` of the word is set when primitive
``64g + j`` of the pass is binned to the tile. Its coarse word holds bit
``g`` set exactly when that fine word is nonzero. After the pass is flushed,
every fine word whose coarse bit is set holds exactly the pass's bits. A
fine word whose coarse bit is clear may hold anything, because the block
writes only nonzero words (byte strobes cover nonzero words only) and never
clears memory. Coarse words live on chip and are visible to tests through
the front-end subsystem's read port.

Vertex processing
-----------------

Floating-point rules
~~~~~~~~~~~~~~~~~~~~

Every FP32 operation of the block is one of the following, applied in exactly
the order written in this document. Inputs that are denormal are taken as
zero of the same sign. A result is first rounded to 24 significant bits, to
nearest with ties to even, with an unbounded exponent. A rounded result whose
magnitude is below 2^-126 becomes zero of the same sign, and one at or above
2^128 becomes infinity of the same sign. NaN results are the quiet NaN
0x7FC00000.

.. list-table::
   :header-rows: 1

   * - Name
     - Result
   * - ``fmul(a, b)``
     - rounded ``a * b``
   * - ``fadd(a, b)``
     - rounded ``a + b``; an exact zero sum is +0 unless both inputs are -0
   * - ``i2f(n)``
     - integer ``n`` rounded to FP32
   * - ``f2i(a)``
     - FP32 ``a`` rounded to the nearest integer, ties to even; a NaN or
       infinite ``a`` gives no integer and the caller's rule applies
   * - ``recip(a)``
     - the reciprocal procedure below

``recip(a)`` for a finite nonzero ``a``: let ``a = (-1)^s * m * 2^e`` with
``m`` in [1, 2) and ``f`` its 23 fraction bits. The seed is ``r0 =
RECIP_SEED[f[22:15]] * 2^-16`` with ``RECIP_SEED[i] = round(2^24 / (256 + i +
0.5))``, an integer of at most 16 bits. Then, with ``x = m`` as FP32,
``t1 = fmul(x, r0)``, ``r1 = fmul(r0, fadd(2.0, -t1))``,
``t2 = fmul(x, r1)``, ``r2 = fmul(r1, fadd(2.0, -t2))``, and the result is
``(-1)^s * r2 * 2^-e`` rounded as above (only the flush and overflow rules
can apply). ``recip(0)`` is not used.

Primitive assembly
~~~~~~~~~~~~~~~~~~

Vertices of a draw are numbered from 0 in stream order, restart beats
excluded. A restart beat discards any partial primitive and restarts
assembly, as if the draw began again at the next beat. Triangle lists take
vertices ``(3i, 3i+1, 3i+2)``. Strips take ``(i, i+1, i+2)`` for even ``i``
and ``(i+1, i, i+2)`` for odd ``i``, counted from the last restart. Fans take
``(0, i+1, i+2)`` counted from the last restart. Point lists take every
vertex ``i``, line lists ``(2i, 2i+1)`` and line strips ``(i, i+1)``, counted
from the last restart. Vertices left over at the end of a draw are
discarded. The primitives of a draw are numbered from 0 in assembly order
across restarts, and this number is the primitive index of the source record,
whether the primitive is drawn or dropped.

Per-vertex arithmetic
~~~~~~~~~~~~~~~~~~~~~

For each vertex ``(x, y, z, w)`` after the denormal flush:

1. The vertex is bad when any component is NaN or infinite.
2. Outcodes, by exact FP32 comparison: left ``x < -w``, right ``x > w``,
   bottom ``y < -w``, top ``y > w``, near ``z < 0``, far ``z > w``, and
   w-plane ``w < 2^-20``.
3. Unless the w-plane bit is set: ``rw = recip(w)``, ``xn = fmul(x, rw)``,
   ``yn = fmul(y, rw)``, ``zn = fmul(z, rw)``,
   ``xs = fadd(fmul(xn, VP_SCALE_X), VP_OFFSET_X)`` and likewise ``ys``.
4. ``X = f2i(xs * 256)``, ``Y = f2i(ys * 256)``. The scaling by 256 is exact
   unless it overflows to infinity. The vertex is outside the guard band when
   ``xs`` or ``ys`` is NaN or infinite or ``X`` or ``Y`` lies outside
   ``[-2^20, 2^20 - 1]``, which is the half-open band [-4096, 4096) pixels.
5. ``Z = f2i(fmul(zn, 16777215.0))`` clamped to ``[0, 16777215]``.

Screen y grows downward: row 0 of the render target is at the lowest
address. Pixel ``(px, py)`` covers ``X`` in ``[256 px, 256 px + 256)`` and
``Y`` likewise.

Per-primitive decisions
~~~~~~~~~~~~~~~~~~~~~~~

In this order, each counted as listed in the register map:

1. any bad vertex: dropped (CNT_NAN);
2. the AND of the three vertices' outcodes nonzero: culled (CNT_CULLED);
3. any vertex with the near, far or w-plane bit, or outside the guard band:
   sent to the clipper (CNT_CLIPPED);
4. otherwise the primitive goes to setup as it is.

A triangle or line segment sent to the clipper is replaced by what the
clipper emits, in its place in the stream, as described under Clipping. Points
and lines take these decisions with the narrower band given under Points and
lines.

Clipping
~~~~~~~~

The clipper takes a triangle with corners ``V0``, ``V1``, ``V2`` in the corner
order of primitive assembly, or a line segment with corners ``V0``, ``V1``.
Each clipper vertex holds the position ``(x, y, z, w)`` after the denormal
flush and the FP32 weights ``(b1, b2)`` of source vertices 1 and 2. The
weights of ``V0``, ``V1`` and ``V2`` are (0, 0), (1.0, 0) and (0, 1.0). The
polygon ``P0 ... Pn-1`` starts as the corners in that order and is clipped
against seven planes in the order of the table. Each plane gives every vertex
a signed distance ``d``. The vertex is outside the plane when ``d < 0`` and
inside otherwise, so a zero distance of either sign is inside. The same
distance is used to classify the vertex and to place new vertices.

.. list-table::
   :header-rows: 1

   * - Order
     - Plane
     - Distance ``d``
   * - 1
     - w
     - ``fadd(w, -2^-20)``
   * - 2
     - near
     - ``z``
   * - 3
     - far
     - ``fadd(w, -z)``
   * - 4
     - x low
     - ``fadd(fmul(x, VP_SCALE_X), fmul(w, fadd(VP_OFFSET_X, 4096.0)))``
   * - 5
     - x high
     - ``fadd(fmul(x, -VP_SCALE_X), fmul(w, fadd(4096.0, -VP_OFFSET_X)))``
   * - 6
     - y low
     - ``fadd(fmul(y, VP_SCALE_Y), fmul(w, fadd(VP_OFFSET_Y, 4096.0)))``
   * - 7
     - y high
     - ``fadd(fmul(y, -VP_SCALE_Y), fmul(w, fadd(4096.0, -VP_OFFSET_Y)))``

A negated operand such as ``-VP_SCALE_X`` is the FP32 value with its sign bit
inverted, which is exact. For ``w > 0`` the last four planes are the guard band
``xs >= -4096``, ``xs <= 4096``, ``ys >= -4096`` and ``ys <= 4096`` in screen
pixels, multiplied by ``w`` so that no divide is needed. A segment is clipped
with 4032.0 in place of 4096.0 in planes 4 to 7, which leaves room for its
expansion. The viewport words are those in effect for the primitive's draw.

For each plane, in order:

1. When no vertex is outside, the polygon is unchanged.
2. When every vertex is outside, the polygon is empty and the primitive emits
   nothing.
3. Otherwise a triangle's polygon is rebuilt by visiting the edges ``(Pi,
   Pi+1)`` for ``i = 0 ... n-1``, with ``Pn = P0``. An inside ``Pi`` is
   appended, and when exactly one of ``Pi`` and ``Pi+1`` is outside, the
   intersection of the edge is appended after it. A segment keeps ``P0``,
   or replaces it with the intersection when it is outside, followed by
   ``P1`` or the intersection in the same way.

The intersection of an edge is computed from its endpoints in canonical order,
so two primitives that share an edge get the same bits. The key of a vertex is
the 128-bit unsigned integer ``{x, y, z, w}`` of its flushed FP32 bit
patterns, ``x`` in the most significant word. ``E`` is the endpoint with the
smaller key and ``F`` the other one, and ``dE`` and ``dF`` are their distances
to the plane. Then::

   q = fadd(dE, -dF)
   t = fmul(dE, recip(q))
   c = fadd(cE, fmul(t, fadd(cF, -cE)))   for c in x, y, z, w, b1, b2

A convex polygon gains at most one vertex per plane, so a triangle ends with
at most ten vertices and the clipper holds ten. The primitive is dropped and
emits nothing when any of the following occurs:

* a distance computed for any plane is NaN or infinite
* a ``q`` is NaN or infinite
* a component of an intersection is NaN or infinite
* the inside vertices plus the intersections of a plane number more than
  ten, which rounding can cause only in a polygon that is nearly degenerate
* ``xs`` or ``ys`` of an output corner is NaN or infinite

Each corner of the final polygon, whether an original vertex or an
intersection, takes steps 3 to 5 of the per-vertex arithmetic with the
viewport of the primitive's draw, whatever its ``w`` (an intersection on the w
plane can round to just below ``2^-20``). ``X`` and ``Y`` are then clamped to
``[-2^20, 2^20 - 1]``, because a corner on a guard-band plane can round just
past the band. The corner's weights go to the source record as ``f2i(fmul(b1,
2^20))`` and ``f2i(fmul(b2, 2^20))``, each clamped to ``[0, 2^20]``, and its
``w`` as the clipped FP32 value.

A triangle whose final polygon has ``m >= 3`` vertices is emitted as the fan
``(P0, Pk, Pk+1)`` for ``k = 1 ... m-2``, in increasing ``k``. Every fan
triangle carries the primitive index and draw index of its source triangle,
goes through setup as any triangle and takes its own ID there. A segment that
keeps two vertices goes to line expansion with its clipped ends, their ``w``
and weights. The source primitive was counted in CNT_CLIPPED when it was sent
to the clipper, and an empty or dropped result is not counted again. The
pipeline of clip holds the stream while a primitive is clipped, so the emitted
triangles stay in submission order with the primitives around them.

Points and lines
~~~~~~~~~~~~~~~~

A point or line that leaves the per-primitive decisions for setup is expanded
in screen space to a quadrilateral with corners ``Q0`` to ``Q3``, which goes
to setup as two triangles. The point size ``S`` is POINT_SIZE[15:0] and the
line width ``L`` is POINT_SIZE[31:16], both in 1/256 pixel, and a line width
field of zero gives ``L = 256``. The word in effect for a primitive is the
last one before its draw in the ring.

The per-primitive decisions take a point with its one vertex and a line with
its two. A vertex of a point or line counts as outside the guard band also
when ``X`` or ``Y`` lies outside ``[-2^20 + 2^14, 2^20 - 2^14 - 1]``, the
band [-4032, 4032) pixels, so that every corner lies inside the guard band. A
point outside this band is counted in CNT_CLIPPED and dropped, since none of
it can reach a render target. A point with the near, far or w-plane bit is
culled by the second decision. A line sent to the clipper is clipped as a
segment whose guard-band planes use 4032.0 in place of 4096.0, and its
clipped ends are expanded as below.

A line runs from its first end ``(X0, Y0)`` to its second end ``(X1, Y1)``,
which are the vertices in assembly order or the clipped ends. It is x-major
when ``|X1 - X0| >= |Y1 - Y0|``, so a tie and a line of zero length are
x-major, and y-major otherwise. With ``h = S >> 1`` for a point at ``(X, Y)``
and ``h = L >> 1`` for a line, the corners are:

.. list-table::
   :header-rows: 1

   * - Corner
     - Point
     - x-major line
     - y-major line
   * - ``Q0``
     - ``(X - h, Y - h)``
     - ``(X0, Y0 - h)``
     - ``(X0 - h, Y0)``
   * - ``Q1``
     - ``(X - h + S, Y - h)``
     - ``(X1, Y1 - h)``
     - ``(X1 - h, Y1)``
   * - ``Q2``
     - ``(X - h + S, Y - h + S)``
     - ``(X1, Y1 - h + L)``
     - ``(X1 - h + L, Y1)``
   * - ``Q3``
     - ``(X - h, Y - h + S)``
     - ``(X0, Y0 - h + L)``
     - ``(X0 - h + L, Y0)``

A line is thus widened across its minor axis, and its ends are cut square to
the major axis. Every corner coordinate is clamped to ``[-2^20, 2^20 - 1]``,
which can take effect only for a clipped end that rounding has placed more
than 32 pixels outside its planes.

Triangle 0 has the corners ``(Q0, Q1, Q2)`` and triangle 1 the corners ``(Q0,
Q2, Q3)``, as corners 0, 1 and 2 in that order, and triangle 0 goes to setup
first. A corner takes the depth ``Z``, the clip-space ``w`` and the source
weights of the end it is made from: ``Q0`` and ``Q3`` from the first end,
``Q1`` and ``Q2`` from the second, and every corner of a point from the point.
The ends of an unclipped line have the weights (0, 0) and (1.0, 0), a point
has (0, 0), and clipped ends carry their weights from the clipper. Both
triangles carry the primitive index and draw index of the point or line in
their source records.

The two triangles are never face-culled. Otherwise setup treats each as any
triangle: each is rejected and counted on its own for zero area or a box off
the target, and each that is accepted takes the next primitive ID. The two
triangles therefore take consecutive IDs unless one is rejected or a pass
ends between them, and a line of zero length gives two zero-area triangles.
Coverage follows the top-left rule, and the diagonal ``Q0 Q2`` covers a
sample in exactly one of the two triangles. A point therefore covers exactly
the samples with ``X - h <= Px < X - h + S`` and ``Y - h <= Py < Y - h + S``.

Triangle setup
~~~~~~~~~~~~~~

With vertices ``(Xi, Yi, Zi)``, ``dx1 = X1 - X0``, ``dy1 = Y1 - Y0``,
``dx2 = X2 - X0``, ``dy2 = Y2 - Y0`` and the exact integer
``area2 = dx1 * dy2 - dx2 * dy1``:

1. ``area2 = 0``: rejected (CNT_ZERO_AREA).
2. The triangle is front-facing when ``area2 > 0`` and RASTER[2] is clear, or
   ``area2 < 0`` and RASTER[2] is set. Culled by the cull mode
   (CNT_FACE) unless it came from a point or line.
3. The pixel box is ``[min(Xi) >> 8, max(Xi) >> 8]`` by
   ``[min(Yi) >> 8, max(Yi) >> 8]`` with arithmetic shifts. A box wholly
   outside ``[0, width - 1]`` by ``[0, height - 1]`` is culled
   (CNT_OFF_TARGET).
4. The triangle gets the next ID, and its record holds ``Z0``,
   ``rarea = recip(i2f(area2))``,
   ``dzdx = fmul(i2f(dz1 * dy2 - dz2 * dy1), rarea)`` and
   ``dzdy = fmul(i2f(dz2 * dx1 - dz1 * dx2), rarea)``, with
   ``dz1 = Z1 - Z0`` and ``dz2 = Z2 - Z0``. The integer products and
   differences are exact.

Edge functions
~~~~~~~~~~~~~~

For the edges ``(0,1)``, ``(1,2)`` and ``(2,0)`` and a point ``P`` in
1/256-pixel units, ``E_ij(P) = (Xj - Xi)(Py - Yi) - (Yj - Yi)(Px - Xi)``.
With ``s`` the sign of ``area2``, the normalized edge is ``N_ij = s E_ij``,
which is positive inside. Its coefficients are ``A = -s (Yj - Yi)`` for x and
``B = s (Xj - Xi)`` for y. An edge is top-left when ``A > 0``, or ``A = 0``
and ``B > 0``. A sample at ``P`` is covered when, for all three edges,
``N > 0``, or ``N = 0`` on a top-left edge, and its pixel lies inside the
render target.

Sample positions in 1/256 pixel from the pixel's top-left corner:

.. list-table::
   :header-rows: 1

   * - Samples
     - s0
     - s1
     - s2
     - s3
   * - 4
     - (96, 32)
     - (224, 96)
     - (32, 160)
     - (160, 224)
   * - 1
     - (128, 128)
     -
     -
     -

Binning
~~~~~~~

The tile box is the pixel box divided by TILE_SIZE (arithmetic shift) and
clamped to the tiles of the render target, ``[0, ceil(width/TILE_SIZE) -
1]`` and likewise in y. A box of at most 2x2 tiles marks every tile in it.
For a larger box, tile ``(tx, ty)`` is marked when, for every edge, the
largest of ``N`` at the four points ``(256 T tx + {0, 256 T}, 256 T ty + {0,
256 T})`` is at least zero, with ``T = TILE_SIZE``. This is conservative, so
a tile holding a covered sample is always marked.

Rasterization
-------------

The back end renders the passes in binning order. For every tile of the
render target, in block order (blocks row by row, the tiles of a block row by
row) it visits the primitives binned to the tile in ascending ID order. A
primitive's covered samples in the tile are tested, shaded and blended in
that order. Pixels outside the render target are never rasterized, loaded or
stored.

Depth
~~~~~

Depth is unorm24. Let ``(Tx, Ty)`` be the tile's top-left pixel, ``dX =
256 Tx - X0`` and ``dY = 256 Ty - Y0`` (exact in FP32). The tile's plane
origin is ``zt = fadd(fadd(fmul(dzdx, i2f(dX)), fmul(dzdy, i2f(dY))),
i2f(Z0))``, taken as the signed fixed-point ``Zt = f2i(zt * 2^16)`` clamped to
``[-(2^47 - 1), 2^47 - 1]`` (a NaN or infinite ``zt`` clamps by its sign, NaN
to zero). The steps are ``Gx = f2i(dzdx * 2^20)`` and ``Gy = f2i(dzdy *
2^20)``, clamped to ``[-(2^40 - 1), 2^40 - 1]`` the same way. A sample at
``(u, v)`` sixteenths of a pixel from the tile origin has depth
``clamp((Zt + Gx u + Gy v + 2^15) >> 16, 0, 16777215)`` with an arithmetic
shift. Sample positions in sixteenths are those above divided by 16.

Barycentrics
~~~~~~~~~~~~

For the pixel center ``C = (256 px + 128, 256 py + 128)``,
``b1 = fmul(i2f(E_20(C)), rarea)`` and ``b2 = fmul(i2f(E_01(C)), rarea)``.

Depth and stencil test
~~~~~~~~~~~~~~~~~~~~~~

The depth/stencil sample holds depth in [23:0] and stencil in [31:24]. For
each covered sample: if stencil is enabled, ``func(ref & read mask, stored &
read mask)`` is tested first and a failing sample takes the stencil-fail
operation and is removed. Then, if the depth test is enabled, ``func(depth,
stored depth)`` is tested and a failing sample takes the depth-fail operation
and is removed. A surviving sample takes the depth-pass operation and, with
depth write enabled and the depth test enabled, stores its depth. Stencil
operations write only the bits of the write mask and only when stencil is
enabled. With the depth test disabled every sample passes the depth test and
depth is not written.

A quad is the aligned 2x2 pixel group whose top-left pixel has even
coordinates. A quad of a primitive is sent to the shader when at least one of
its samples is covered and, for a draw tested early, survives the tests.
Its request carries the coverage that remains and the barycentrics of all
four pixels. Every covered quad of a late draw is sent, so the hierarchical
depth reject never skips a block of a late draw. A quad of an early draw
that meets a late quad still outstanding at its position is tested at
retire instead, and its request
then carries its raster coverage.

A draw with shader discard or shader depth is tested late, after shading: the
killed pixels' samples are removed first, and with shader depth every sample
of a pixel takes the shader's depth for that pixel. Other draws are tested
before shading, and a quad left with no covered sample is not shaded. The
results are the same as if every test were made in primitive order at retire.

Color
-----

Formats and conversions
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Format
     - Bytes per pixel
     - Encoding
   * - RGBA8
     - 4
     - R [7:0], G [15:8], B [23:16], A [31:24], unorm8
   * - RGB565
     - 2
     - B [4:0], G [10:5], R [15:11], unorm; A reads as 1.0
   * - RGBA16F
     - 8
     - R [15:0], G [31:16], B [47:32], A [63:48], FP16

FP16 arithmetic follows the FP32 rules with 11 significant bits, minimum
normal 2^-14, overflow at 2^16 and the quiet NaN 0x7E00. Denormal operands
are taken as zero in every FP16 operation and comparison. FP16 operations are ``hmul`` and ``hadd``.
A unorm value ``c`` of ``n`` bits converts to FP16 as ``c / (2^n - 1)``
rounded to nearest even. FP16 ``v`` converts to unorm ``n`` as NaN to 0,
clamped to [0, 1], then ``floor(v (2^n - 1) + 1/2)`` exactly. FP16 converts to RGBA16F with denormals flushed to zero of the same sign
and NaN replaced by 0x7E00. The clear color converts to the format
the same way.

Blending
~~~~~~~~

For each sample that survives the tests, the source is the shader's color of
its pixel and the destination is the stored sample converted to FP16. With
blending disabled the result is the source. Otherwise each of R, G, B uses
the color equation and factors, and A the alpha ones:

* ``ADD``: ``hadd(hmul(src, sf), hmul(dst, df))``
* ``SUBTRACT``: ``hadd(hmul(src, sf), -hmul(dst, df))``
* ``REV_SUBTRACT``: ``hadd(hmul(dst, df), -hmul(src, sf))``
* ``MIN``, ``MAX``: ``src < dst ? src : dst`` and ``src > dst ? src : dst``
  on the flushed operands, factors unused; a NaN operand makes the comparison
  false

Factors are taken per channel: ``ONE_MINUS_x`` is ``hadd(1.0, -x)``,
``SRC_ALPHA_SATURATE`` is ``min(src A, hadd(1.0, -dst A))`` for R, G, B and
1.0 for A, and the constant factors use BLEND_CONST. The result converts to
the format and only the channels of the write mask are stored.

Resolve
~~~~~~~

In the last pass of a frame each pixel of the render target is written to
the color surface at ``RT_COLOR_BASE + y * RT_COLOR_PITCH + x * bytes``. At
four samples each unorm channel is ``(c0 + c1 + c2 + c3 + 2) >> 2``, and each
FP16 channel is the FP32 sum ``(c0 + c1) + (c2 + c3)`` of the exact FP32
values, times 0.25, rounded to FP16. At one sample the sample is written.
Writes cover only pixels inside the render target, with byte strobes where a
beat is partly outside.

Sample surfaces
~~~~~~~~~~~~~~~

In a pass that is not the last of its frame every tile's color and
depth/stencil samples are stored to the scratch surfaces, and every pass that
is not the first loads them back. With depth store enabled, the last pass
also stores the depth/stencil samples to RT_DEPTH_BASE. A sample surface is
row-major with pitch ``round_up(width, 16) * SAMPLES * bytes`` and sample
``s`` of pixel ``(x, y)`` at ``base + y * pitch + (x * SAMPLES + s) *
bytes``, with 4 bytes per depth/stencil sample and the format's bytes per
color sample. Only pixels inside the render target are loaded or stored.

Tile stores
~~~~~~~~~~~

Every store burst of the back end is issued on one AXI ID (ID 4), and store
bursts leave in copy order. Tiles are copied in the order they are rendered,
and every burst of a tile leaves before any burst of the next tile. The 8x8
blocks of a tile are copied as their quads retire, so the order of the blocks
within a tile is free. Within a block the pixel rows are taken from the top,
and each row gives its color burst before its depth/stencil burst. Blocks
that lie wholly outside the render target give no burst.

A resolve store writes one burst per pixel row of the tile. The burst starts
at the row's first pixel, ``RT_COLOR_BASE + y * RT_COLOR_PITCH + x0 *
bytes`` for the tile's left edge ``x0``, which always falls on a beat,
and covers the tile's pixels of that row inside the render target, with
strobes on whole pixels. A full row is 2, 4 or 8 beats at ``TILE_SIZE`` 32
(RGB565, RGBA8, RGBA16F) and 1, 2 or 4 beats at 16. The burst of a tile row
is issued with the copy of the last of the blocks of its block row inside the
render target to be copied, at that block's row, so every block of the block
row is already in the store buffer.

A sample store (a scratch surface, or RT_DEPTH_BASE in the last pass with
depth store enabled) writes one burst per pixel row of each block and
surface, covering the block's pixels of that row inside the render target,
with strobes on whole samples. A full color row is ``8 * SAMPLES * bytes``
bytes and a depth/stencil row ``8 * SAMPLES * 4``. At one sample an RGB565
row is 16 bytes, in the lower or upper half of one beat.

A burst that would cross a 4 KB boundary is issued as two bursts, the first
ending at the boundary and the second starting there, one after the other.
Every burst address is the first byte of the row, or of its second part,
rounded down to 32 bytes.

A tile load of a pass is not issued before every store burst of the
previous pass of the frame has received its write response, so a load never
reads a tile whose store is still in the store buffer or in flight. Within
that limit the load of a block starts once its tile has passed the window
check and the previous tile of the same tile buffer set has released the
block, but not before every tile opened earlier has started the loads of all
its blocks. Loads are therefore issued in tile order, and can run while
earlier tiles are still rendering or storing. A pass ends, and ``frame done``
is set for the last pass of a frame, only after every store burst of the pass
has received its write response.

Window checks
~~~~~~~~~~~~~

Before the first burst of a tile's load or store, the clipped byte range of
every row of the tile on every surface it touches must lie inside
``[RT_WIN_BASE, RT_WIN_LIMIT)``. A tile that fails is never started and
raises a render-target-window fault. Every write of a pass region must lie
inside the bin window.

Tiles are checked ahead of rasterization. The back end checks a tile when it
takes the tile into one of its four tile slots, once the tile two before it
in the same tile buffer set has copied every block out of the tile buffer. A
tile can therefore be checked while up to three tiles before it are still
loading or rendering, and while older tiles are still storing. Those earlier
tiles can belong to the previous pass, including the last pass of the
previous frame. A render-target-window fault can be logged, and the abort
start, while earlier tiles are still in progress. No load or store
burst of the failing tile or of a later tile is issued. The tiles are opened
for rasterization before they are checked, so the fine-word and record reads
of the failing tile and of up to two tiles after it may already have been
issued on the back-end master, and they complete under the abort rules. The
earlier tiles end under the abort rules: in the last pass of a frame a tile
whose resolve store has started completes it, and every other tile is
dropped, so a tile between the one storing and the failing one may be left
unwritten. When the earlier tiles belong to the last pass of the previous
frame, ``frame done`` is set for that frame only if its last pass had every
tile stored and every write response received before the abort began.

Faults and abort
----------------

.. list-table::
   :header-rows: 1

   * - Code
     - Fault
     - Primitive ID
     - Address field
   * - 1
     - illegal opcode
     - 0xFFFF
     - byte address (RING_BASE plus offset) of the header
   * - 2
     - packet past RING_TAIL
     - 0xFFFF
     - byte address (RING_BASE plus offset) of the header
   * - 3
     - state out of range
     - 0xFFFF
     - byte address (RING_BASE plus offset) of the offending dword
   * - 4
     - stream framing
     - 0xFFFF
     - zero
   * - 5
     - bin window
     - 0xFFFF
     - first failing byte address
   * - 6
     - render-target window
     - 0xFFFF
     - first byte of the first failing row
   * - 7
     - front-end bus error
     - by burst, below
     - burst address
   * - 8
     - back-end bus error
     - by burst, below
     - burst address
   * - 9
     - shader tag not outstanding
     - 0xFFFF
     - the tag
   * - 10
     - watchdog
     - 0xFFFF
     - zero
   * - 11
     - shader time limit
     - 0xFFFF
     - the tag

A fault logs a record (code, context, pass, primitive ID, address) in a FIFO
of eight records. Records travel to the log one a clock, and none is dropped
on the way. FAULT_STATUS lost counts the
faults whose record found eight records held when it reached the log, and
nothing else. It saturates at 255, so every raised fault is either logged or
counted. A read burst with ``SLVERR`` or
``DECERR`` on any of its beats is one fault. FAULT_POP drops the oldest record
and leaves the lost count unchanged. A FAULT_POP with no record held is
ignored. The fault clear sets the lost count to zero and keeps the records
held.

Order of faults
~~~~~~~~~~~~~~~

Except for shader faults, the faults of one source are logged in the order
they are raised. The sources are:

.. list-table::
   :header-rows: 1

   * - Source
     - Codes
   * - cmd decode
     - 1, 2, 3
   * - cmd ring reads
     - 7 on a ring read
   * - watchdog
     - 10
   * - clip
     - 4
   * - setup
     - 5, and 7 on a record write
   * - mask writes
     - 7 on a fine-segment write (5 is reserved and never raised)
   * - mask reads
     - 7 on a fine-segment read (5 is reserved and never raised)
   * - pfetch
     - 8 on a fine-word, record or state read
   * - order
     - 9, 11
   * - wb window check
     - 6
   * - wb store
     - 8 on a write
   * - wb load
     - 8 on a read

Shader faults of different responses can be logged in either order, because
order judges the responses from a queue per lane and tag bank.

Setup, mask writes and mask reads each report at most one fault a clock. The
bin window and the pass bases are written only while the block is idle, and a
pass holds work from its start until its buffer is released, so they never
change under a pass whose region passed the check at its start. A record
burst or fine segment therefore never fails the window check, and the only
bin-window fault of setup is that of a pass start. When it meets a
record-write bus error in the same clock, the bin-window fault is logged
first.

Between sources the order of the log is free, so faults of two sources raised
within a few clocks of each other can be logged in either order, except as
follows.

The faults of the command stream (codes 1 to 3), the framing fault and the
bin-window fault are raised in ring order. cmd decodes ahead of the stream,
but it raises a packet's fault only when clip and setup have finished every
packet and stream beat ahead of that packet, and clip raises a framing fault
only when setup has taken every primitive assembled from the beats ahead of
the failing beat. The first of these faults in ring order therefore starts
the abort, and the packets behind it raise nothing. A draw ahead of a bad
packet whose beats never arrive holds the packet's fault back until the
watchdog expires. Bus errors, render-target window faults, shader faults and
the watchdog are raised when the block detects them, so their order against
other faults depends on the timing of the block and of memory. A packet or
framing fault that is still held back when such a fault starts the abort is
not raised.

In particular, the order between a render-target window fault and a fault of
a tile opened before the failing one is free, because the failing tile is
checked while the earlier tiles are still in progress. This holds for bus
errors on the fine-word, record, load and store bursts of those tiles and for
shader faults of their quads. Each source waits in a queue of its own on the
way to the log and the queues are served in turn, so a fault raised a few
clocks before the window fault can still be logged after it, and the first
of the two to be logged starts the abort. The same holds for a bus error on a
fine-word or record read of a later tile. Window faults of two tiles are
logged in the order in which the tiles were opened.

Pass and primitive of a record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Faults of cmd and clip, the watchdog and a bus error on a ring read name the
pass that setup holds open when the fault is raised, or the number of the
next pass when none is open. For a packet or framing fault this is the pass
in which the faulting packet or beat would have been binned, because of the
order above: after an END_FRAME it is the next pass. A bin-window fault names
the pass whose region failed the check. A bus error on a setup-record or
fine-segment burst names the pass that the burst belongs to. A back-end bus
error names the pass of its burst, and a render-target window fault the pass
of the failing tile, which can be the pass after the one being rendered. A
shader fault names the pass whose quads were last taken for shading when
the fault is raised. A pass that is aborted, or fails its bin-window check,
has used its number.

A bus error names a primitive by the burst that failed:

* a burst of setup records: the lowest primitive whose record the burst
  writes, in whole or in part;
* a burst of state records: the primitive whose setup record follows the
  burst's first state record;
* a fine-segment burst of the front end, write or read: ``64 g`` for the
  group ``g`` of the burst's first segment, which is the lowest ID a bit of
  that segment can stand for;
* a setup-record read of the back end: that primitive;
* any other burst (ring reads, state-record and fine-mask reads of the back
  end, tile loads and stores): 0xFFFF.

Abort
~~~~~

The first fault starts an abort. A stream framing fault is detected at the
counted last beat when it lacks ``vs_tlast``, or at an earlier beat that has
it. The address of a render-target window fault is the first byte of the
first failing row, taking the surfaces in the order scratch color load,
scratch depth load, color or scratch color store, depth store. Code 11 is
logged once per abort, with the tag of the first quad retired without a
response.

No later than 22 clocks after the transfer that raises the first fault (the
error response, the shader response or the failing stream beat), the abort has
begun and no unit starts work any more. For a framing fault that waits for the
work ahead of it, the 22 clocks count from the clock in which clip and setup
have finished that work and received its record write responses.

During the abort every unit discards its queued work, issued bursts complete
and every outstanding AXI response is received, and both pass buffers are
freed. A render-target tile whose resolve store has started is completed, so
no render-target tile is half-written. A resolve store has started once the
address of its tile's first burst has been accepted (AW). A started tile is
copied to the end as its blocks retire, and every one of its bursts, color and
depth, is issued. Other tiles are dropped unwritten, including blocks of them
already held in the store buffer. Stores to scratch surfaces stop at a burst
boundary: no store burst of a tile that has not started is issued once the
abort has begun, and every burst whose address was accepted receives all its
beats. A quad whose shader response has not arrived 256 cycles into the abort
is retired with no coverage, and its tag stays out of use until its response
arrives or the block is reset. Such a late response is accepted without a
fault and only frees the tag.

When the abort has finished, STATUS has ``fault`` set, IRQ_STATUS ``fault`` is
set and the block is idle. This is within 2,000 cycles of the fault when the
memory returns read data 60 cycles after the read address and a write response
60 cycles after the burst's last data beat, and takes addresses and write data
and presents responses in 75% of clocks at random, or is faster. With a slower
memory the abort still ends, later, because a started tile must be finished.
No write falls outside the windows during an abort. The fault clears
CONTROL.enable when it starts the abort.

A fault raised during an abort, or while STATUS ``fault`` is set, is logged
or counted as lost and has no other effect. Only bus errors on bursts issued
before the abort and shader faults can be raised then.

From the abort until software clears the fault, clip accepts and discards
every vertex beat. Discarding is not work: once the abort has finished,
STATUS reads idle and not busy on every cycle until the clear, whether beats
arrive or not.

Restart
~~~~~~~

Software must stop and drain its vertex source before it clears the fault.
It then writes RING_TAIL, and RING_HEAD where the ring is to be read from
another offset, and sets CONTROL.enable. Fetching always starts from the
value RING_HEAD holds, and ring data fetched before the fault is dropped. The
state after the clear is that after reset except for the items below, so the
restarted work is a function of the registers and the ring alone.

.. list-table::
   :header-rows: 1

   * - State
     - After the fault clear
   * - registers written by software
     - kept
   * - CONTROL.enable
     - clear, since the fault cleared it
   * - RING_HEAD
     - kept: the offset of the faulting packet after a packet fault,
       otherwise the offset after the last packet that cmd decoded, which
       may lie past the point of the fault
   * - IRQ_STATUS
     - kept, until software clears the bits
   * - fault log
     - records kept, lost count zero
   * - counters and FRAME_COUNT
     - kept
   * - state words
     - reset values, so software sends its state again
   * - frames and passes
     - the first draw or END_FRAME opens a new frame, whose first pass takes
       number 0 and pass buffer 0
   * - shader tags
     - a tag whose quad was retired without a response stays out of use
       until the response arrives. Such a tag is not outstanding work, so its
       response neither makes the block busy nor locks the registers

After a packet or framing fault the counters hold exactly the work ahead of
the fault in ring order. After any other fault they depend on how far the
front end had got.

NaN and infinite vertices, zero-area triangles, culled and clipped-away
primitives are not faults.
