#include "Vchd_ram_1p.h"
#include "unit_bench.h"

using unit::Bits;

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_ram_1p dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  const int width = std::stoi(bench.plusarg("width", "0"));
  const int depth = std::stoi(bench.plusarg("depth", "0"));
  bench.check(width > 0 && depth > 0, "+width= and +depth= must give the bench's WIDTH and DEPTH");
  if (width <= 0 || depth <= 0) return bench.finish();

  std::vector<Bits> contents(depth, Bits(width));
  std::vector<bool> written(depth, false);
  bool read_pending = false;
  int read_address = 0;
  long reads_checked = 0;

  // a few hot addresses make back-to-back write and read of one word common
  const int hot = std::min(depth, 4);
  int write_percent = 50;
  int enable_percent = 70;
  long cycles = 20000;
  if (bench.test() == "fill") {
    write_percent = 100;
    enable_percent = 100;
    cycles = depth;
  } else if (bench.test() != "random") {
    bench.check(false, "unknown test " + bench.test());
  }

  for (int pass = 0; pass < (bench.test() == "fill" ? 2 : 1); ++pass) {
    for (long i = 0; i < cycles; ++i) {
      bool enable = bench.chance(enable_percent);
      bool write = bench.chance(write_percent);
      int address;
      if (bench.test() == "fill") {
        address = static_cast<int>(i);
        write = pass == 0;
      } else {
        address = static_cast<int>(bench.chance(30) ? bench.below(hot) : bench.below(depth));
      }
      Bits data = bench.random_bits(width);
      dut.en = enable;
      dut.we = write;
      unit::put(dut.addr, unit::from_u64(32, address));
      unit::put(dut.wdata, data);
      dut.eval();

      // read data of the previous cycle's read
      if (read_pending && written[read_address]) {
        Bits got = unit::get(dut.rdata, width);
        bench.check(got == contents[read_address],
                    "read " + std::to_string(read_address) + " got " + got.hex() + " expected " +
                        contents[read_address].hex());
        ++reads_checked;
      }
      read_pending = enable && !write;
      read_address = address;
      if (enable && write) {
        contents[address] = data;
        written[address] = true;
      }
      unit::rising_edge(bench.context(), dut);
    }
  }
  dut.en = 0;
  dut.eval();
  if (read_pending && written[read_address]) {
    bench.check(unit::get(dut.rdata, width) == contents[read_address], "last read");
  }
  bench.check(reads_checked > cycles / 10, "too few reads checked");
  dut.final();
  return bench.finish();
}
