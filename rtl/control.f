rtl/control/ebc_counters.sv
rtl/control/ebc_table_port.sv
rtl/control/ebc_commit.sv
rtl/control/ebc_stream_bank.sv
rtl/control/ebc_beam_bank.sv
rtl/control/ebc_control_regs.sv
rtl/control/ebc_control_table.sv
rtl/control/ebc_control.sv
