// Simulation loop of the Verilator coverage builds
//
// A hierarchical block deletes its model in its final process, so the coverage
// file is written before the final processes run, not after as in the loop
// that --binary makes. The design has no final process of its own to count.
#include <memory>

#include "Vsim.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vsim> model{new Vsim{context.get(), ""}};

  while (!context->gotFinish()) {
    model->eval();
    if (!model->eventsPending()) break;
    context->time(model->nextTimeSlot());
  }

  context->coveragep()->write();
  model->final();
  return 0;
}
