// SerDes link model

module ebc_tb_link #(
  parameter int unsigned Latency = 24,
  parameter int unsigned Seed = 1
) (
  input  logic         clk_i,
  input  int unsigned  flip_percent_i,
  input  int unsigned  drop_percent_i,
  input  int unsigned  junk_percent_i,
  input  logic         valid_i,
  input  logic         sop_i,
  input  logic [511:0] data_i,
  output logic         valid_o,
  output logic         sop_o,
  output logic [511:0] data_o
);
  logic         valid_line[Latency];
  logic         sop_line[Latency];
  logic [511:0] data_line[Latency];

  logic         dropping;
  int unsigned  state;
  int unsigned  flips;
  int unsigned  drops;
  int unsigned  junk;

  // Step a private generator so that links stay independent of the test's own
  function automatic int unsigned step(ref int unsigned value);
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  initial begin
    state = Seed * 32'h9E37_79B9 + 32'h1234_5677;
    dropping = 1'b0;
    flips = 0;
    drops = 0;
    junk = 0;
    for (int i = 0; i < Latency; i++) begin
      valid_line[i] = 1'b0;
      sop_line[i] = 1'b0;
      data_line[i] = '0;
    end
  end

  always @(posedge clk_i) begin
    logic         valid;
    logic         sop;
    logic [511:0] data;

    valid = valid_i === 1'b1;
    sop = sop_i === 1'b1;
    data = data_i;

    // Drop whole packets, found by the start-of-packet bit
    if (valid && sop) begin
      dropping = (step(state) % 100) < drop_percent_i;
      if (dropping) drops++;
    end
    if (dropping && valid) valid = 1'b0;

    // Flip one bit of a flit
    if (valid && (step(state) % 100) < flip_percent_i) begin
      data[step(state) % 512] ^= 1'b1;
      flips++;
    end

    // Fill idle cycles with junk flits
    if (!valid && (step(state) % 100) < junk_percent_i) begin
      valid = 1'b1;
      sop = (step(state) & 1) != 0;
      for (int w = 0; w < 16; w++) data[32*w+:32] = step(state);
      junk++;
    end

    for (int i = Latency - 1; i > 0; i--) begin
      valid_line[i] <= valid_line[i-1];
      sop_line[i] <= sop_line[i-1];
      data_line[i] <= data_line[i-1];
    end
    valid_line[0] <= valid;
    sop_line[0] <= sop;
    data_line[0] <= data;
  end

  assign valid_o = valid_line[Latency-1];
  assign sop_o = sop_line[Latency-1];
  assign data_o = data_line[Latency-1];
endmodule
