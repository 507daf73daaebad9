// Eburonia-BC reference model

package ebc_ref_pkg;

  `include "ebc_ref_dsp.svh"
  `include "ebc_ref_packet.svh"
  `include "ebc_ref_spectrometer.svh"
  `include "ebc_ref_stream.svh"
  `include "ebc_ref_ring.svh"
  `include "ebc_ref_node.svh"
  `include "ebc_ref_commit.svh"

endpackage
