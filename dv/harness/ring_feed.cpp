#include "ring_feed.h"

namespace chd {

StreamBeat stream_beat(const model::Beat& beat) {
  StreamBeat out;
  out.xyzw[0] = beat.x;
  out.xyzw[1] = beat.y;
  out.xyzw[2] = beat.z;
  out.xyzw[3] = beat.w;
  out.restart = beat.restart;
  out.last = beat.last;
  return out;
}

void first_access_after_reset(Env& env, StreamDriver& stream, AxilDriver& regs,
                              const model::Beat& first, uint64_t reset_cycles,
                              uint64_t held_cycles) {
  env.ticks(reset_cycles);
  regs.present_during_reset(true);
  const int id_read = regs.read(reg::kId);
  stream.present_in_reset = true;
  stream.push(stream_beat(first));
  env.ticks(held_cycles);
  env.release_reset();
  env.run_until([&] { return regs.done(id_read); }, 1000, "first register read after reset");
  regs.present_during_reset(false);
  stream.present_in_reset = false;
  if (regs.data(id_read) != reg::kIdValue)
    env.error(strf("ID read in the first cycle after reset: 0x%08x", regs.data(id_read)));
}

void feed_scene(Env& env, StreamDriver& stream, AxilDriver& regs, Memory& mem, const Scene& scene,
                uint32_t ring_base, uint32_t ring_size, uint32_t& ring_tail, uint64_t poll_cycles,
                size_t skip_beats) {
  for (size_t i = skip_beats; i < scene.beats.size(); ++i) stream.push(stream_beat(scene.beats[i]));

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
