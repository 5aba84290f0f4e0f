#include "ring_feed.h"

namespace chd {

void feed_scene(Env& env, StreamDriver& stream, AxilDriver& regs, Memory& mem, const Scene& scene,
                uint32_t ring_base, uint32_t ring_size, uint32_t& ring_tail, uint64_t poll_cycles,
                size_t skip_beats) {
  for (size_t i = skip_beats; i < scene.beats.size(); ++i) {
    const model::Beat& b = scene.beats[i];
    StreamBeat beat;
    beat.xyzw[0] = b.x;
    beat.xyzw[1] = b.y;
    beat.xyzw[2] = b.z;
    beat.xyzw[3] = b.w;
    beat.restart = b.restart;
    beat.last = b.last;
    stream.push(beat);
  }

  size_t pos = 0;
  size_t packet = 0;
  while (pos < scene.dwords.size() && !env.stopped()) {
    const uint32_t head = regs.read_now(reg::kRingHead);
    const uint32_t used = (ring_tail + ring_size - head) % ring_size;
    const uint32_t space = ring_size - 4 - used;
    size_t end = pos;
    while (packet < scene.packet_ends.size() && (scene.packet_ends[packet] - pos) * 4 <= space) {
      end = scene.packet_ends[packet];
      ++packet;
    }
    if (end == pos) {
      env.ticks(poll_cycles);
      continue;
    }

    for (size_t i = pos; i < end; ++i) {
      mem.write32(ring_base + ring_tail, scene.dwords[i]);
      ring_tail = (ring_tail + 4) % ring_size;
    }
    regs.write_now(reg::kRingTail, ring_tail);
    pos = end;
  }
}

}  // namespace chd
