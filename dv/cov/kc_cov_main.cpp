#include <cstdlib>
#include <memory>

#include "Vcov_top.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

VerilatedContext* live_context = nullptr;

// the upd_em testbench ends with a dpi call of exit, which never returns to main
void write_coverage() {
  if (live_context) live_context->coveragep()->write();
  live_context = nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vcov_top> top{new Vcov_top{context.get(), ""}};
  live_context = context.get();
  std::atexit(write_coverage);

  // simulate until $finish
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();
  write_coverage();
  return 0;
}
