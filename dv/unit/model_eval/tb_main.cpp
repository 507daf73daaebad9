// Clock driver for the model evaluator testbench

#include <memory>

#include "Vtb_model_eval.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  const auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const auto top = std::make_unique<Vtb_model_eval>(context.get(), "tb");

  // Toggle the clock without the timing scheduler, which is several times slower here
  top->clk = 0;
  while (!context->gotFinish()) {
    top->clk = !top->clk;
    top->eval();
    context->timeInc(8);
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return context->gotError() ? 1 : 0;
}
