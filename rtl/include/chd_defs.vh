// fixed formats shared by every unit; included inside a module body after
// chd_params.vh, so no include guard

// axi4 masters and axi4-lite slave
localparam AXI_ADDR_W = 32;
localparam AXI_DATA_W = 256;
localparam AXI_STRB_W = AXI_DATA_W / 8;
localparam AXI_ID_W = 4;
localparam AXI_LEN_W = 8;
localparam AXI_MAX_BEATS = 16;
localparam [2:0] AXI_SIZE_32B = 3'd5;
localparam [1:0] AXI_BURST_INCR = 2'b01;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_RESP_EXOKAY = 2'b01;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;
localparam AXIL_ADDR_W = 12;
localparam AXIL_DATA_W = 32;

// requester numbers, the top two bits of the master id
localparam [1:0] FE_REQ_CMD = 2'd0;
localparam [1:0] FE_REQ_RECORD = 2'd1;
localparam [1:0] FE_REQ_MASK = 2'd2;
localparam [1:0] BE_REQ_PFETCH = 2'd0;
localparam [1:0] BE_REQ_WB = 2'd1;
localparam AXI_SUB_ID_W = 2;

// vertex stream
localparam VS_DATA_W = 128;
localparam FP32_W = 32;

// screen fixed point: 21-bit signed, 8 fraction bits
localparam FIX_W = 21;
localparam FIX_FRAC = 8;
localparam DEPTH_W = 24;
localparam [DEPTH_W-1:0] DEPTH_MAX = 24'hFFFFFF;
localparam STENCIL_W = 8;

// command packets
localparam [7:0] OP_NOP = 8'h00;
localparam [7:0] OP_SET_STATE = 8'h01;
localparam [7:0] OP_DRAW = 8'h02;
localparam [7:0] OP_END_FRAME = 8'h03;

// draw topologies
localparam TOPO_W = 3;
localparam [2:0] TOPO_TRI_LIST = 3'd0;
localparam [2:0] TOPO_TRI_STRIP = 3'd1;
localparam [2:0] TOPO_TRI_FAN = 3'd2;
localparam [2:0] TOPO_POINT_LIST = 3'd3;
localparam [2:0] TOPO_LINE_LIST = 3'd4;
localparam [2:0] TOPO_LINE_STRIP = 3'd5;

// state words written by SET_STATE
localparam STATE_WORDS = 22;
localparam STATE_WORD_W = 5;
localparam [4:0] SW_RASTER = 5'd0;
localparam [4:0] SW_DEPTH = 5'd1;
localparam [4:0] SW_STENCIL = 5'd2;
localparam [4:0] SW_STENCIL_OPS = 5'd3;
localparam [4:0] SW_BLEND = 5'd4;
localparam [4:0] SW_BLEND_CONST_RG = 5'd5;
localparam [4:0] SW_BLEND_CONST_BA = 5'd6;
localparam [4:0] SW_POINT_SIZE = 5'd7;
localparam [4:0] SW_VP_SCALE_X = 5'd8;
localparam [4:0] SW_VP_OFFSET_X = 5'd9;
localparam [4:0] SW_VP_SCALE_Y = 5'd10;
localparam [4:0] SW_VP_OFFSET_Y = 5'd11;
localparam [4:0] SW_RT_SIZE = 5'd12;
localparam [4:0] SW_RT_FORMAT = 5'd13;
localparam [4:0] SW_RT_COLOR_BASE = 5'd14;
localparam [4:0] SW_RT_COLOR_PITCH = 5'd15;
localparam [4:0] SW_RT_DEPTH_BASE = 5'd16;
localparam [4:0] SW_SCRATCH_COLOR_BASE = 5'd17;
localparam [4:0] SW_SCRATCH_DEPTH_BASE = 5'd18;
localparam [4:0] SW_CLEAR_COLOR_RG = 5'd19;
localparam [4:0] SW_CLEAR_COLOR_BA = 5'd20;
localparam [4:0] SW_CLEAR_DEPTH = 5'd21;

// cull modes and compare functions
localparam [1:0] CULL_NONE = 2'd0;
localparam [1:0] CULL_FRONT = 2'd1;
localparam [1:0] CULL_BACK = 2'd2;
localparam [2:0] CMP_NEVER = 3'd0;
localparam [2:0] CMP_LESS = 3'd1;
localparam [2:0] CMP_EQUAL = 3'd2;
localparam [2:0] CMP_LEQUAL = 3'd3;
localparam [2:0] CMP_GREATER = 3'd4;
localparam [2:0] CMP_NOTEQUAL = 3'd5;
localparam [2:0] CMP_GEQUAL = 3'd6;
localparam [2:0] CMP_ALWAYS = 3'd7;

// stencil operations
localparam [2:0] SOP_KEEP = 3'd0;
localparam [2:0] SOP_ZERO = 3'd1;
localparam [2:0] SOP_REPLACE = 3'd2;
localparam [2:0] SOP_INCR_SAT = 3'd3;
localparam [2:0] SOP_DECR_SAT = 3'd4;
localparam [2:0] SOP_INVERT = 3'd5;
localparam [2:0] SOP_INCR_WRAP = 3'd6;
localparam [2:0] SOP_DECR_WRAP = 3'd7;

// blend equations and factors
localparam [2:0] BEQ_ADD = 3'd0;
localparam [2:0] BEQ_SUBTRACT = 3'd1;
localparam [2:0] BEQ_REV_SUBTRACT = 3'd2;
localparam [2:0] BEQ_MIN = 3'd3;
localparam [2:0] BEQ_MAX = 3'd4;
localparam [3:0] BF_ZERO = 4'd0;
localparam [3:0] BF_ONE = 4'd1;
localparam [3:0] BF_SRC_COLOR = 4'd2;
localparam [3:0] BF_ONE_MINUS_SRC_COLOR = 4'd3;
localparam [3:0] BF_DST_COLOR = 4'd4;
localparam [3:0] BF_ONE_MINUS_DST_COLOR = 4'd5;
localparam [3:0] BF_SRC_ALPHA = 4'd6;
localparam [3:0] BF_ONE_MINUS_SRC_ALPHA = 4'd7;
localparam [3:0] BF_DST_ALPHA = 4'd8;
localparam [3:0] BF_ONE_MINUS_DST_ALPHA = 4'd9;
localparam [3:0] BF_CONSTANT_COLOR = 4'd10;
localparam [3:0] BF_ONE_MINUS_CONSTANT_COLOR = 4'd11;
localparam [3:0] BF_CONSTANT_ALPHA = 4'd12;
localparam [3:0] BF_ONE_MINUS_CONSTANT_ALPHA = 4'd13;
localparam [3:0] BF_SRC_ALPHA_SATURATE = 4'd14;

// render target formats
localparam [1:0] FMT_RGBA8 = 2'd0;
localparam [1:0] FMT_RGB565 = 2'd1;
localparam [1:0] FMT_RGBA16F = 2'd2;

// draw state record, 256 bits, packed from the draw state words
localparam STATE_RECORD_W = 256;
localparam SR_DEPTH_FUNC_LSB = 0;
localparam SR_DEPTH_TEST_EN = 3;
localparam SR_DEPTH_WRITE_EN = 4;
localparam SR_SHADER_DISCARD = 5;
localparam SR_SHADER_DEPTH = 6;
localparam SR_STENCIL_EN = 7;
localparam SR_STENCIL_FUNC_LSB = 8;
localparam SR_STENCIL_REF_LSB = 11;
localparam SR_STENCIL_READ_MASK_LSB = 19;
localparam SR_STENCIL_WRITE_MASK_LSB = 27;
localparam SR_STENCIL_FAIL_OP_LSB = 35;
localparam SR_DEPTH_FAIL_OP_LSB = 38;
localparam SR_DEPTH_PASS_OP_LSB = 41;
localparam SR_BLEND_EN = 44;
localparam SR_COLOR_EQ_LSB = 45;
localparam SR_ALPHA_EQ_LSB = 48;
localparam SR_SRC_COLOR_LSB = 51;
localparam SR_DST_COLOR_LSB = 55;
localparam SR_SRC_ALPHA_LSB = 59;
localparam SR_DST_ALPHA_LSB = 63;
localparam SR_WRITE_MASK_LSB = 67;
localparam SR_BLEND_CONST_LSB = 128;
localparam SR_USED_W = 71;

// setup record, beat 0 (read by the back end)
localparam RECORD_W = 256;
localparam REC_X0_LSB = 0;
localparam REC_Y0_LSB = 21;
localparam REC_X1_LSB = 42;
localparam REC_Y1_LSB = 63;
localparam REC_X2_LSB = 84;
localparam REC_Y2_LSB = 105;
localparam REC_Z0_LSB = 126;
localparam REC_DZDX_LSB = 150;
localparam REC_DZDY_LSB = 182;
localparam REC_RAREA_LSB = 214;
localparam REC_STATE_LSB = 246;

// source record, beat 1 (read by the shader only)
localparam SRC_NUMBER_LSB = 0;
localparam SRC_W0_LSB = 32;
localparam SRC_W1_LSB = 64;
localparam SRC_W2_LSB = 96;
localparam SRC_WEIGHTS_LSB = 128;
localparam SRC_WEIGHT_W = 21;
localparam [20:0] SRC_WEIGHT_ONE = 21'h100000;

// cmd to clip token
localparam [1:0] CTOK_STATE = 2'd0;
localparam [1:0] CTOK_DRAW = 2'd1;
localparam [1:0] CTOK_END_FRAME = 2'd2;
localparam CTOK_KIND_LSB = 0;
localparam CTOK_INDEX_LSB = 2;
localparam CTOK_VALUE_LSB = 7;
localparam CTOK_W = 39;

// clip to setup token
localparam [1:0] STOK_TRI = 2'd0;
localparam [1:0] STOK_STATE = 2'd1;
localparam [1:0] STOK_END_FRAME = 2'd2;
localparam [1:0] STOK_DRAW = 2'd3;
localparam VERTEX_W = FIX_W + FIX_W + DEPTH_W;
localparam STOK_KIND_LSB = 0;
localparam STOK_V0_LSB = 2;
localparam STOK_V1_LSB = STOK_V0_LSB + VERTEX_W;
localparam STOK_V2_LSB = STOK_V1_LSB + VERTEX_W;
localparam STOK_SOURCE_LSB = STOK_V2_LSB + VERTEX_W;
localparam STOK_NO_CULL = STOK_SOURCE_LSB + 256;
localparam STOK_W = STOK_NO_CULL + 1;
localparam STOK_INDEX_LSB = 2;
localparam STOK_VALUE_LSB = 7;

// setup to bin token
localparam [0:0] BTOK_PRIM = 1'b0;
localparam [0:0] BTOK_FLUSH = 1'b1;
localparam EDGE_AB_W = 22;
localparam EDGE_C_W = 44;
localparam EDGE_W = EDGE_AB_W + EDGE_AB_W + EDGE_C_W;
localparam BOX_COORD_W = 7;

// bin to mask block record
localparam [0:0] MREC_BLOCK = 1'b0;
localparam [0:0] MREC_FLUSH = 1'b1;

// back-end tile tokens
localparam [1:0] TTOK_PRIM = 2'd0;
localparam [1:0] TTOK_TILE_BEGIN = 2'd1;
localparam [1:0] TTOK_TILE_END = 2'd2;
localparam [1:0] TTOK_STATE = 2'd3;

// quad payload
localparam QUAD_DEPTHS_W = QUAD_COVERAGE_W * DEPTH_W;
localparam QUAD_BARY_W = 4 * 2 * FP32_W;
localparam FP16_W = 16;
localparam QUAD_COLOR_W = 4 * 4 * FP16_W;
localparam QUAD_SHADER_DEPTH_W = 4 * DEPTH_W;

// fault codes
localparam FAULT_CODE_W = 8;
localparam [7:0] FAULT_NONE = 8'd0;
localparam [7:0] FAULT_ILLEGAL_OPCODE = 8'd1;
localparam [7:0] FAULT_PAST_TAIL = 8'd2;
localparam [7:0] FAULT_STATE_RANGE = 8'd3;
localparam [7:0] FAULT_STREAM_FRAMING = 8'd4;
localparam [7:0] FAULT_BIN_WINDOW = 8'd5;
localparam [7:0] FAULT_RT_WINDOW = 8'd6;
localparam [7:0] FAULT_FE_BUS = 8'd7;
localparam [7:0] FAULT_BE_BUS = 8'd8;
localparam [7:0] FAULT_SHADER_TAG = 8'd9;
localparam [7:0] FAULT_WATCHDOG = 8'd10;
localparam [7:0] FAULT_SHADER_TIMEOUT = 8'd11;
localparam FAULT_RECORD_W = 8 + 8 + 16 + 32;

// register byte offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_BUILD = 12'h004;
localparam [11:0] REG_CONTROL = 12'h008;
localparam [11:0] REG_STATUS = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;
localparam [11:0] REG_RING_BASE = 12'h020;
localparam [11:0] REG_RING_SIZE = 12'h024;
localparam [11:0] REG_RING_HEAD = 12'h028;
localparam [11:0] REG_RING_TAIL = 12'h02C;
localparam [11:0] REG_PASS_BASE0 = 12'h030;
localparam [11:0] REG_PASS_BASE1 = 12'h034;
localparam [11:0] REG_BIN_WIN_BASE = 12'h038;
localparam [11:0] REG_BIN_WIN_LIMIT = 12'h03C;
localparam [11:0] REG_RT_WIN_BASE = 12'h040;
localparam [11:0] REG_RT_WIN_LIMIT = 12'h044;
localparam [11:0] REG_CONTEXT = 12'h048;
localparam [11:0] REG_FRAME_COUNT = 12'h04C;
localparam [11:0] REG_WATCHDOG = 12'h050;
localparam [11:0] REG_FAULT_STATUS = 12'h060;
localparam [11:0] REG_FAULT_CODE = 12'h064;
localparam [11:0] REG_FAULT_CONTEXT = 12'h068;
localparam [11:0] REG_FAULT_PRIM = 12'h06C;
localparam [11:0] REG_FAULT_ADDR = 12'h070;
localparam [11:0] REG_FAULT_POP = 12'h074;
localparam [11:0] REG_CNT_PRIMS = 12'h080;
localparam [11:0] REG_CNT_NAN = 12'h084;
localparam [11:0] REG_CNT_CULLED = 12'h088;
localparam [11:0] REG_CNT_CLIPPED = 12'h08C;
localparam [11:0] REG_CNT_ZERO_AREA = 12'h090;
localparam [11:0] REG_CNT_FACE = 12'h094;
localparam [11:0] REG_CNT_OFF_TARGET = 12'h098;
localparam [11:0] REG_CNT_PASSES = 12'h09C;
localparam [31:0] CHD_ID_VALUE = 32'h43484454;

// control, status and interrupt bits
localparam CTRL_ENABLE = 0;
localparam CTRL_FAULT_CLEAR = 1;
localparam STAT_BUSY = 0;
localparam STAT_IDLE = 1;
localparam STAT_FAULT = 2;
localparam STAT_ERROR = 3;
localparam STAT_DRAINING = 4;
localparam IRQ_FRAME_DONE = 0;
localparam IRQ_FAULT = 1;
localparam IRQ_RING_EMPTY = 2;

// latencies of the fp32 and fp16 blocks
`include "chd_fp.vh"
