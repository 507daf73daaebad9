// Ring link model self-test

module tb_link;
  import ebc_pkg::*;
  import ebc_ref_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ebc_tb_link_if ctl (.clk(clk));
  logic valid_i = 1'b0;
  logic sop_i = 1'b0;
  logic [511:0] data_i = '0;
  logic valid_o;
  logic sop_o;
  logic [511:0] data_o;
  logic [511:0] seen[$];
  logic seen_sop[$];
  longint unsigned seen_cycle[$];
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  ebc_tb_link #(
    .Latency(4),
    .Seed(3)
  ) u_link (
    .clk_i(clk),
    .ctl(ctl),
    .valid_i(valid_i),
    .sop_i(sop_i),
    .data_i(data_i),
    .valid_o(valid_o),
    .sop_o(sop_o),
    .data_o(data_o)
  );

  always @(posedge clk) begin
    if (valid_o === 1'b1) begin
      seen.push_back(data_o);
      seen_sop.push_back(sop_o);
      seen_cycle.push_back(cycle);
    end
    cycle++;
  end

  // Data packet of beam 2 stream 1 with random sums, one unit after another
  function automatic ebc_ref_ring_packet packet(int unsigned unit);
    ebc_ref_ring_packet value;
    value = new();
    value.kind = 0;
    value.beam = 2;
    value.stream = 1;
    value.timestamp = 64'd1_250_999_903_232 + 512 * unit;
    value.log2n = 10;
    value.chunk = 1;
    value.beam_epoch = 16'h1234;
    value.stream_epoch = 16'h0C01;
    value.contributors = 2;
    value.hops = 1;
    for (int c = 0; c < ChunkChannels; c++) begin
      value.re[c] = int'($urandom_range(0, 2000)) - 1000;
      value.im[c] = int'($urandom_range(0, 2000)) - 1000;
    end
    value.seal();
    return value;
  endfunction

  task automatic send(ebc_ref_ring_packet value);
    foreach (value.flits[i]) begin
      @(negedge clk);
      valid_i = 1'b1;
      sop_i = i == 0;
      data_i = value.flits[i];
    end
    @(negedge clk);
    valid_i = 1'b0;
    sop_i = 1'b0;
    data_i = '0;
    repeat (12) @(negedge clk);
  endtask

  // The flits that left the link must be the first ones of a packet
  task automatic expect_flits(string what, ebc_ref_ring_packet want, int unsigned count);
    int unsigned errors_before;
    errors_before = errors;
    if (seen.size() != count) begin
      $display("  %s: %0d flits left the link, expected %0d", what, seen.size(), count);
      errors++;
    end
    for (int i = 0; i < count && i < seen.size(); i++) begin
      if (seen[i] !== want.flits[i]) begin
        $display("  %s: flit %0d differs", what, i);
        errors++;
      end
    end
    seen.delete();
    seen_sop.delete();
    seen_cycle.delete();
    if (errors == errors_before) $display("tb_link: %s as expected", what);
    else $display("tb_link: %s wrong", what);
  endtask

  function automatic void arm_rewrite(int beam, longint unsigned from, bit [479:0] mask,
                                      longint add);
    ctl.rewrite_beam = beam;
    ctl.rewrite_from = from;
    ctl.rewrite_xor = mask;
    ctl.rewrite_add = add;
    ctl.rewrite_pending = 1'b1;
  endfunction

  initial begin
    ebc_ref_ring_packet sent;
    ebc_ref_ring_packet want;
    bit [479:0] mask;
    repeat (3) @(negedge clk);

    // Move the timestamp back a unit and change the beam epoch, CRC made good,
    // once the unit before has crossed the link whole
    sent = packet(0);
    send(sent);
    expect_flits("unit before the late rewrite", sent, RingPacketFlits);
    sent = packet(1);
    want = sent.copy();
    want.timestamp -= 512;
    want.beam_epoch ^= 16'h00A5;
    want.seal();
    mask = '0;
    mask[119:104] = 16'h00A5;
    arm_rewrite(2, 0, mask, -512);
    send(sent);
    expect_flits("timestamp and epoch rewrite", want, RingPacketFlits);
    if (ctl.rewrite_pending !== 1'b0 || ctl.trace_header !== want.flits[0]) begin
      $display("  the rewrite is still pending or the trace header differs");
      errors++;
    end

    // Leave the packets of another beam and of earlier units alone
    sent = packet(2);
    arm_rewrite(3, 0, mask, 0);
    send(sent);
    expect_flits("packet of another beam", sent, RingPacketFlits);
    sent = packet(3);
    arm_rewrite(-1, sent.timestamp + 512, mask, 0);
    send(sent);
    expect_flits("unit before the first rewritten one", sent, RingPacketFlits);
    if (ctl.rewrite_pending !== 1'b1) begin
      $display("  a packet that does not match took the rewrite");
      errors++;
    end
    ctl.rewrite_pending = 1'b0;

    // Raise the hops and change the chunk of any beam
    sent = packet(4);
    want = sent.copy();
    want.hops ^= 8'hF0;
    want.chunk ^= 1;
    want.seal();
    mask = '0;
    mask[159:152] = 8'hF0;
    mask[103:96] = 8'h01;
    arm_rewrite(-1, 0, mask, 0);
    send(sent);
    expect_flits("hops and chunk rewrite", want, RingPacketFlits);

    // Cut a packet after flit 5, then pass the next one whole
    sent = packet(5);
    ctl.cut_flit = 5;
    ctl.cut_pending = 1'b1;
    send(sent);
    expect_flits("packet cut after flit 5", sent, 6);
    // A late rewrite must not take the unit after the cut one
    sent = packet(6);
    arm_rewrite(-1, 0, '0, -512);
    send(sent);
    expect_flits("packet after the cut", sent, RingPacketFlits);
    if (ctl.rewrite_pending !== 1'b1) begin
      $display("  a late rewrite took the unit after a cut packet");
      errors++;
    end

    // It takes the next unit, whose unit before crossed whole
    sent = packet(7);
    want = sent.copy();
    want.timestamp -= 512;
    want.seal();
    send(sent);
    expect_flits("late rewrite after a whole packet", want, RingPacketFlits);

    // Put a run of three skip headers of the link's own on the line, each a packet
    begin
      ebc_ref_ring_packet skips[3];
      int unsigned errors_before;
      errors_before = errors;
      foreach (skips[i]) begin
        skips[i] = packet(8 + i);
        skips[i].kind = 1;
        skips[i].flags = 8'h80;
        skips[i].seal();
        ctl.inject_flits[i] = skips[i].flits[0];
      end
      ctl.inject_length = 3;
      ctl.inject_headers = 1'b1;
      ctl.inject_gap = 1;
      ctl.inject_left = 1;
      repeat (12) @(negedge clk);
      if (seen.size() != 3 || ctl.inject_left != 0) begin
        $display("  run of skip headers: %0d flits left the link, expected 3", seen.size());
        errors++;
      end
      for (int i = 0; i < 3 && i < seen.size(); i++) begin
        if (seen[i] !== skips[i].flits[0] || seen_sop[i] !== 1'b1) begin
          $display("  run of skip headers: flit %0d differs or has no start of packet", i);
          errors++;
        end
        if (i > 0 && seen_cycle[i] != seen_cycle[i-1] + 1) begin
          $display("  run of skip headers: flit %0d left %0d cycles after the one before", i,
                   seen_cycle[i] - seen_cycle[i-1]);
          errors++;
        end
      end
      seen.delete();
      seen_sop.delete();
      seen_cycle.delete();
      ctl.inject_headers = 1'b0;
      if (errors == errors_before) $display("tb_link: run of skip headers as expected");
      else $display("tb_link: run of skip headers wrong");
    end

    if (errors == 0) $display("TEST tb_link PASS");
    else $display("TEST tb_link FAIL (%0d errors)", errors);
    $finish;
  end
endmodule
