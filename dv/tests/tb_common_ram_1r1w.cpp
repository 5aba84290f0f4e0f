#include "Vchd_ram_1r1w.h"
#include "unit_bench.h"

using unit::Bits;

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_ram_1r1w dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  const int width = std::stoi(bench.plusarg("width", "0"));
  const int depth = std::stoi(bench.plusarg("depth", "0"));
  const int lane_width = std::stoi(bench.plusarg("lane", "0"));
  bench.check(width > 0 && depth > 0 && lane_width > 0 && width % lane_width == 0,
              "+width=, +depth= and +lane= must give the bench's parameters");
  if (bench.test() != "random" && bench.test() != "collide") {
    bench.check(false, "unknown test " + bench.test());
  }
  if (width <= 0 || depth <= 0 || lane_width <= 0) return bench.finish();
  const int lanes = width / lane_width;

  // lane-wise contents and which lanes were ever written
  std::vector<Bits> contents(depth, Bits(width));
  std::vector<std::vector<bool>> written(depth, std::vector<bool>(lanes, false));
  bool read_pending = false;
  Bits read_expected(width);
  std::vector<bool> read_known(lanes, false);
  long lanes_checked = 0;

  const bool collide = bench.test() == "collide";
  const int hot = std::min(depth, collide ? 2 : 4);
  for (long i = 0; i < 20000; ++i) {
    bool write = bench.chance(60);
    bool read = bench.chance(60);
    int write_address = static_cast<int>(bench.chance(collide ? 80 : 30) ? bench.below(hot)
                                                                         : bench.below(depth));
    int read_address = collide && bench.chance(70) ? write_address
                       : bench.chance(30)          ? static_cast<int>(bench.below(hot))
                                                   : static_cast<int>(bench.below(depth));
    Bits data = bench.random_bits(width);
    Bits mask = bench.random_bits(lanes);
    dut.wr_en = write;
    dut.rd_en = read;
    unit::put(dut.wr_addr, unit::from_u64(32, write_address));
    unit::put(dut.rd_addr, unit::from_u64(32, read_address));
    unit::put(dut.wr_data, data);
    unit::put(dut.wr_mask, mask);
    dut.eval();

    if (read_pending) {
      Bits got = unit::get(dut.rd_data, width);
      for (int lane = 0; lane < lanes; ++lane) {
        if (!read_known[lane]) continue;
        Bits got_lane = got.slice(lane * lane_width, lane_width);
        Bits want_lane = read_expected.slice(lane * lane_width, lane_width);
        bench.check(got_lane == want_lane, "lane " + std::to_string(lane) + " got " +
                                               got_lane.hex() + " expected " + want_lane.hex());
        ++lanes_checked;
      }
    }

    // a read in the same cycle as a write sees the old contents
    read_pending = read;
    if (read) {
      read_expected = contents[read_address];
      read_known = written[read_address];
    }
    if (write) {
      for (int lane = 0; lane < lanes; ++lane) {
        if (!mask.bit(lane)) continue;
        contents[write_address].place(lane * lane_width,
                                      data.slice(lane * lane_width, lane_width));
        written[write_address][lane] = true;
      }
    }
    unit::rising_edge(bench.context(), dut);
  }
  bench.check(lanes_checked > 1000, "too few lanes checked");
  dut.final();
  return bench.finish();
}
