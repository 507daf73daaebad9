// Clock driver for the model evaluator testbench

#include <memory>

#include "Vtb_model_eval.h"
#include "verilated.h"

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
  return context->gotError() ? 1 : 0;
}
