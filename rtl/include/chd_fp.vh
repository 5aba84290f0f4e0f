// fixed latencies of the fp32 and fp16 blocks, in enabled cycles; included
// inside a module body, either alone or through chd_defs.vh, so no include guard

// fp32
localparam FP_MUL_LATENCY = 3;
localparam FP_ADD_LATENCY = 4;
localparam FP_I2F_LATENCY = 3;
localparam FP_F2I_LATENCY = 2;
localparam FP_RECIP_LATENCY = 1 + 2 * (2 * FP_MUL_LATENCY + FP_ADD_LATENCY) + 1;

// fp16
localparam HP_MUL_LATENCY = 2;
localparam HP_ADD_LATENCY = 3;
localparam HP_MINMAX_LATENCY = 1;
localparam HP_FROM_UNORM_LATENCY = 1;
localparam HP_TO_UNORM_LATENCY = 2;
localparam HP_TO_FP32_LATENCY = 1;
localparam HP_FROM_FP32_LATENCY = 2;
