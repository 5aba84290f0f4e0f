// build-derived sizes; included inside a module body after its parameters
// (TILE_SIZE, PASS_PRIMS, SAMPLES, QUADS_PER_CLOCK), so no include guard

// render target and tiles
localparam RT_MAX_SIZE = 2048;
localparam RT_SIZE_W = 12;
localparam TILE_SHIFT = $clog2(TILE_SIZE);
localparam TILES_PER_AXIS = RT_MAX_SIZE / TILE_SIZE;
localparam TILE_COORD_W = $clog2(TILES_PER_AXIS);
localparam TILE_PIXELS = TILE_SIZE * TILE_SIZE;
localparam TILE_QUADS_PER_AXIS = TILE_SIZE / 2;
localparam QUAD_COORD_W = $clog2(TILE_QUADS_PER_AXIS);
localparam TILE_QUADS = TILE_QUADS_PER_AXIS * TILE_QUADS_PER_AXIS;

// 8x8 pixel blocks inside a tile
localparam PIXEL_BLOCKS_PER_AXIS = TILE_SIZE / 8;
localparam PIXEL_BLOCKS = PIXEL_BLOCKS_PER_AXIS * PIXEL_BLOCKS_PER_AXIS;
localparam PIXEL_BLOCK_W = $clog2(PIXEL_BLOCKS);

// mask blocks of 4x2 tiles
localparam BLOCK_TILES_X = 4;
localparam BLOCK_TILES_Y = 2;
localparam BLOCK_TILES = BLOCK_TILES_X * BLOCK_TILES_Y;
localparam BLOCKS_X = TILES_PER_AXIS / BLOCK_TILES_X;
localparam BLOCKS_Y = TILES_PER_AXIS / BLOCK_TILES_Y;
localparam BLOCKS = BLOCKS_X * BLOCKS_Y;
localparam BLOCK_W = $clog2(BLOCKS);
localparam BLOCK_X_W = $clog2(BLOCKS_X);
localparam BLOCK_Y_W = $clog2(BLOCKS_Y);

// primitive ids and 64-id groups
localparam PRIM_ID_W = $clog2(PASS_PRIMS);
localparam PRIM_COUNT_W = PRIM_ID_W + 1;
localparam GROUP_PRIMS = 64;
localparam GROUPS = PASS_PRIMS / GROUP_PRIMS;
localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
localparam COARSE_WORD_W = GROUPS;
localparam COARSE_ROW_W = BLOCK_TILES * COARSE_WORD_W;
localparam COARSE_ROWS = BLOCKS;
localparam FINE_WORD_W = 64;
localparam FINE_SEGMENT_W = BLOCK_TILES * FINE_WORD_W;
localparam FINE_SEGMENT_BYTES = FINE_SEGMENT_W / 8;

// pass region layout in bytes from the pass base
localparam RECORD_BYTES = 64;
localparam STATE_RECORDS = 256;
localparam STATE_INDEX_W = 8;
localparam STATE_RECORD_BYTES = 32;
localparam PASS_STATE_OFFSET = PASS_PRIMS * RECORD_BYTES;
localparam PASS_FINE_OFFSET = PASS_STATE_OFFSET + STATE_RECORDS * STATE_RECORD_BYTES;
localparam PASS_REGION_BYTES = PASS_FINE_OFFSET + GROUPS * BLOCKS * FINE_SEGMENT_BYTES;

// samples and quads
localparam SAMPLE_W = (SAMPLES > 1) ? $clog2(SAMPLES) : 1;
localparam QUAD_PIXELS = 4;
localparam QUAD_SAMPLES = QUAD_PIXELS * SAMPLES;
localparam QUAD_COVERAGE_W = 16;
localparam LANES = QUADS_PER_CLOCK;
localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

// order unit tags
localparam TAGS = 512;
localparam TAG_W = 9;
