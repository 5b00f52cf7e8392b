// Chain bench main loop

#include <memory>

#include "Vtb_chain.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vtb_chain> top{new Vtb_chain{context.get(), ""}};

  // Run until $finish or until no event is left
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // Write the coverage data before the final processes run. The final process
  // of each hierarchical member deletes its model, and with it the counters
  // that the coverage data points to.
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top->final();
  context->statsPrintSummary();
  return 0;
}
