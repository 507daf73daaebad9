// Resampler testbench classes

package resampler_tb_pkg;

  `include "resampler_case.svh"
  `include "resampler_model.svh"

endpackage
