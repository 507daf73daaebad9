// Macro-tiled RAM array testbench

module tb_ram_tiles;

  // Every array over 4,096 bits in the default, correlator and reduced builds
  localparam int unsigned NumOnePort = 10;
  localparam int unsigned OnePortWidth[NumOnePort] = '{24, 39, 394, 41, 43, 72, 24, 39, 43, 72};
  localparam int unsigned OnePortDepth[NumOnePort] = '{
      8192,
      14336,
      1024,
      256,
      8192,
      4096,
      1024,
      1792,
      1024,
      512
  };
  localparam int unsigned NumReadWrite = 12;
  localparam int unsigned ReadWriteWidth[NumReadWrite] = '{
      289,
      291,
      48,
      48,
      48,
      48,
      48,
      48,
      515,
      515,
      523,
      523
  };
  localparam int unsigned ReadWriteDepth[NumReadWrite] = '{
      4096,
      512,
      128,
      256,
      512,
      1024,
      2048,
      4096,
      64,
      128,
      128,
      256
  };
  // One-read one-write arrays with the write registered per bank, the read
  // given ahead, or both, as the ring's receive queues and skew buffer use them
  localparam int unsigned NumOption = 7;
  localparam int unsigned OptionWidth[NumOption] = '{523, 523, 289, 291, 515, 48, 48};
  localparam int unsigned OptionDepth[NumOption] = '{2048, 4096, 4096, 512, 128, 256, 1024};
  localparam bit OptionWrite[NumOption] = '{1, 1, 1, 1, 1, 1, 0};
  localparam bit OptionAhead[NumOption] = '{1, 1, 1, 1, 1, 0, 1};
  localparam int unsigned NumCases = NumOnePort + NumReadWrite + NumOption;
  localparam int unsigned WatchdogCycles = 200000;

  logic                clk;
  logic                rst_n;
  logic [NumCases-1:0] done;
  logic [NumCases-1:0] pass;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  // Start the reset high, so that every flop sees its edge
  initial begin
    rst_n = 1'b1;
    #20 rst_n = 1'b0;
    #40 rst_n = 1'b1;
  end

  for (genvar index = 0; index < NumOnePort; index++) begin : g_one_port
    tb_ram_tiles_case #(
        .OnePort(1'b1),
        .Width  (OnePortWidth[index]),
        .Depth  (OnePortDepth[index]),
        .Cycles (4 * OnePortDepth[index] > 20000 ? 4 * OnePortDepth[index] : 20000)
    ) u_case (
        .clk_i (clk),
        .rst_ni(rst_n),
        .done_o(done[index]),
        .pass_o(pass[index])
    );
  end

  for (genvar index = 0; index < NumReadWrite; index++) begin : g_read_write
    tb_ram_tiles_case #(
        .OnePort(1'b0),
        .Width  (ReadWriteWidth[index]),
        .Depth  (ReadWriteDepth[index]),
        .Cycles (4 * ReadWriteDepth[index] > 20000 ? 4 * ReadWriteDepth[index] : 20000)
    ) u_case (
        .clk_i (clk),
        .rst_ni(rst_n),
        .done_o(done[NumOnePort+index]),
        .pass_o(pass[NumOnePort+index])
    );
  end

  for (genvar index = 0; index < NumOption; index++) begin : g_option
    tb_ram_tiles_case #(
        .OnePort      (1'b0),
        .Width        (OptionWidth[index]),
        .Depth        (OptionDepth[index]),
        .Cycles       (4 * OptionDepth[index] > 20000 ? 4 * OptionDepth[index] : 20000),
        .RegisterWrite(OptionWrite[index]),
        .ReadAhead    (OptionAhead[index])
    ) u_case (
        .clk_i (clk),
        .rst_ni(rst_n),
        .done_o(done[NumOnePort+NumReadWrite+index]),
        .pass_o(pass[NumOnePort+NumReadWrite+index])
    );
  end

  // Wait for every case and report
  initial begin
    int unsigned cycle;
    $display(
        "tiles: %0d one-port, %0d one-read one-write and %0d registered one-read one-write arrays against flop arrays",
        NumOnePort, NumReadWrite, NumOption);
    cycle = 0;
    while (done !== '1 && cycle < WatchdogCycles) begin
      @(posedge clk);
      cycle++;
    end
    if (done !== '1) begin
      $display("TEST common_ram_tiles_watchdog FAIL");
      $fatal(1, "tb_ram_tiles: watchdog after %0d cycles", cycle);
    end
    $display("TEST common_ram_tiles %s", pass === '1 ? "PASS" : "FAIL");
    if (pass !== '1) begin
      $fatal(1, "tb_ram_tiles: %0d of %0d cases failed", NumCases - $countones(pass), NumCases);
    end
    $finish;
  end

endmodule
