rtl/ring/ebc_ring_pkg.sv
rtl/ring/ebc_skew_buffer.sv
rtl/ring/ebc_beam_lane.sv
rtl/ring/ebc_beam_lanes.sv
rtl/ring/ebc_ring_tx.sv
rtl/ring/ebc_ring_rx_front.sv
rtl/ring/ebc_ring_rx_entries.sv
rtl/ring/ebc_ring_rx_arrival.sv
rtl/ring/ebc_ring_rx.sv
rtl/ring/ebc_ring_checks.sv
rtl/ring/ebc_ring_engine.sv
rtl/ring/ebc_ring_rows.sv
rtl/ring/ebc_ring.sv
