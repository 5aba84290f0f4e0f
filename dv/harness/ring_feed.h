#ifndef CHD_RING_FEED_H
#define CHD_RING_FEED_H

#include <cstddef>
#include <cstdint>

#include "axi_mem.h"
#include "axil.h"
#include "scene.h"
#include "sim.h"
#include "vstream.h"

namespace chd {

// Queues the scene's stream beats from skip_beats on, then copies whole
// packets into the ring as RING_HEAD frees space and writes RING_TAIL after
// each batch, waiting poll_cycles between reads of a full ring. Returns when
// every packet is in the ring or the run has stopped.
void feed_scene(Env& env, StreamDriver& stream, AxilDriver& regs, Memory& mem, const Scene& scene,
                uint32_t ring_base, uint32_t ring_size, uint32_t& ring_tail, uint64_t poll_cycles,
                size_t skip_beats = 0);

}  // namespace chd

#endif
