// tile and job records of wb; included inside a module body after
// chd_params.vh, so no include guard

// render-target words 12 to 21 in the tile token
localparam RT_STATE_W = 10 * 32;
localparam RT_SIZE_LSB = 0;
localparam RT_FORMAT_LSB = 32;
localparam RT_COLOR_BASE_LSB = 64;
localparam RT_PITCH_LSB = 96;
localparam RT_DEPTH_BASE_LSB = 128;
localparam RT_SCRATCH_COLOR_LSB = 160;
localparam RT_SCRATCH_DEPTH_LSB = 192;
localparam RT_CLEAR_COLOR_LSB = 224;
localparam RT_CLEAR_DEPTH_LSB = 288;

// tile sequence numbers per set, wider than the two tiles a set holds so that
// a block's owner never aliases the tile rast is on
localparam SEQ_W = 4;
localparam [SEQ_W-1:0] SEQ_ONE = 1;

// tile record
localparam T_X = 0;
localparam T_Y = T_X + TILE_COORD_W;
localparam T_PASS = T_Y + TILE_COORD_W;
localparam T_FIRST = T_PASS + 8;
localparam T_LAST = T_FIRST + 1;
localparam T_BUFFER = T_LAST + 1;
localparam T_WIDTH = T_BUFFER + 1;
localparam T_HEIGHT = T_WIDTH + 11;
localparam T_FORMAT = T_HEIGHT + 11;
localparam T_DEPTH_STORE = T_FORMAT + 2;
localparam T_PITCH = T_DEPTH_STORE + 1;
localparam T_CLEAR_DEPTH = T_PITCH + 16;
localparam T_COLOR_BASE = T_CLEAR_DEPTH + 32;
localparam T_DEPTH_BASE = T_COLOR_BASE + 32;
localparam T_SCRATCH_COLOR = T_DEPTH_BASE + 32;
localparam T_SCRATCH_DEPTH = T_SCRATCH_COLOR + 32;
localparam TILE_W = T_SCRATCH_DEPTH + 32;

// job record
localparam J_SET = 0;
localparam J_SLOT = 1;
localparam J_BLOCK = 2;
localparam J_NX = J_BLOCK + PIXEL_BLOCK_W;
localparam J_NY = J_NX + 4;
localparam J_PASS = J_NY + 4;
localparam J_BUFFER = J_PASS + 8;
localparam J_RT = J_BUFFER + 1;
localparam J_FORMAT = J_RT + 1;
localparam J_RESOLVE = J_FORMAT + 2;
localparam J_COLOR_ADDR = J_RESOLVE + 1;
localparam J_COLOR_PITCH = J_COLOR_ADDR + 32;
localparam J_COLOR_LOG2 = J_COLOR_PITCH + 17;
localparam J_DEPTH = J_COLOR_LOG2 + 3;
localparam J_DEPTH_ADDR = J_DEPTH + 1;
localparam J_DEPTH_PITCH = J_DEPTH_ADDR + 32;
localparam J_DEPTH_LOG2 = J_DEPTH_PITCH + 17;
localparam J_SEQ = J_DEPTH_LOG2 + 3;
localparam J_TILE_W = J_SEQ + SEQ_W;
localparam JOB_W = J_TILE_W + 6;
