#ifndef CHD_ASSERT_CTL_H
#define CHD_ASSERT_CTL_H

#include <verilated.h>

#include <cstdint>
#include <cstring>

namespace chd {

// Answers the Verilated model's assertion-control queries from a table, since
// the library call behind them, made twice per assertion per clock, cannot be
// inlined. Control is set only by the command line before the first
// evaluation, and scripts/run_tests.py keeps the library call in any build
// whose design or testbench could change it later.
inline uint32_t assert_ctl(VerilatedContext* context, VerilatedAssertCtlQuery query,
                           VerilatedAssertType_t type, VerilatedAssertDirectiveType_t directive) {
  constexpr int kQueries = 8;
  constexpr int kDirectives = 8;
  static VerilatedContext* owner = nullptr;
  static uint32_t answers[kQueries][256][kDirectives];
  static bool known[kQueries][256][kDirectives];
  const unsigned q = static_cast<unsigned>(query);
  if (q >= kQueries || directive >= kDirectives) return context->assertCtlGet(query, type, directive);
  if (owner != context) {
    owner = context;
    std::memset(known, 0, sizeof known);
  }
  if (!known[q][type][directive]) {
    answers[q][type][directive] = context->assertCtlGet(query, type, directive);
    known[q][type][directive] = true;
  }
  return answers[q][type][directive];
}

}  // namespace chd

#endif
