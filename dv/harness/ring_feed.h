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

// The stream beat that carries one vertex beat of a scene.
StreamBeat stream_beat(const model::Beat& beat);

// With reset asserted: after reset_cycles, presents an ID read and the beat
// first and holds them through held_cycles more of reset, so that both meet
// the first cycle after it; then releases reset and checks the ID read.
void first_access_after_reset(Env& env, StreamDriver& stream, AxilDriver& regs,
                              const model::Beat& first, uint64_t reset_cycles,
                              uint64_t held_cycles);

}  // namespace chd

#endif
