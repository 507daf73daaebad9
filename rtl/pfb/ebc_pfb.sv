// Polyphase front end

module ebc_pfb #(
    parameter int unsigned Stream   = 0,
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ebc_pkg::timebase_t         time_i,
    input  ebc_pkg::stream_sw_t        sw_i,
    input  logic                       in_valid_i,
    input  ebc_pkg::smp16_t            in_i,
    input  ebc_pkg::tbl_req_t          tbl_req_i,
    output ebc_pkg::tbl_rsp_t          tbl_rsp_o,
    input  ebc_pkg::ecc_inject_t       inject_i,
    output logic                       init_done_o,
    output ebc_pkg::ecc_event_t  [1:0] ecc_o,
    output logic                       out_valid_o,
    output ebc_pkg::smp18_t            out_o,
    input  logic                       scrub_step_i = 1'b0
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Nmax = 1 << MaxLog2N;
  localparam int unsigned HistBanks = PfbTaps - 1;
  localparam int unsigned PairAddrWidth = MaxLog2N - 1;
  localparam int unsigned PairWidth = 2 * $bits(cplx16_t);
  localparam int unsigned TableDepth = PfbTaps * Nmax;

  typedef logic [2:0] bank_t;
  typedef logic [2:0] age_t;
  typedef logic [PairAddrWidth-1:0] pair_addr_t;
  typedef logic [MaxLog2N-1:0] coef_addr_t;
  typedef logic signed [CoefWidth-1:0] coef_t;

  typedef enum logic [1:0] {
    TblIdle    = 2'd0,
    TblWait    = 2'd1,
    TblRespond = 2'd2,
    TblDone    = 2'd3
  } tbl_state_e;

  // Per-sample state between the RAM read and the multiply
  typedef struct packed {
    logic    valid;
    logic    ready;
    logic    odd;
    logic    enable;
    logic    first;
    age_t    age;
    bank_t   bank;
    logic    refill;
    logic    fill;
    logic    delay;
    index_t  index;
    cplx16_t data;
  } lane_t;

  // Sideband through the multiply-add
  typedef struct packed {
    index_t index;
    logic   first;
    logic   refill;
    logic   fill;
    logic   delay;
    logic   ecc;
  } side_t;

  logic                                        cfg_valid;
  smp16_t                                      cfg_smp;
  logic                                        cfg_enable;
  log2n_t                                      cfg_log2n;
  logic         [         12:0]                cfg_scale;
  logic                                        sel_valid_q;
  smp16_t                                      sel_smp_q;
  logic                                        sel_enable_q;
  log2n_t                                      sel_log2n_q;
  logic                                        init_done_q;
  logic         [HistBanks-1:0]                hist_init_done;
  logic         [  PfbTaps-1:0]                proto_init_done;
  index_t                                      len_mask;
  index_t                                      branch;
  logic                                        first;
  logic                                        odd;
  logic                                        restart;
  smp_flags_t                                  smp_flags;
  bank_t                                       bank_q;
  bank_t                                       bank_cur;
  age_t                                        age_q;
  age_t                                        age_cur;
  logic                                        prev_enable_q;
  log2n_t                                      prev_log2n_q;
  logic         [HistBanks-1:0]                hist_fill_q;
  logic         [HistBanks-1:0]                hist_fill_cur;
  logic         [HistBanks-1:0]                hist_delay_q;
  logic         [HistBanks-1:0]                hist_delay_cur;
  smp_flags_t                                  cur_flags_q;
  smp_flags_t                                  cur_flags_cur;
  cplx16_t                                     even_data_q;
  pair_addr_t                                  pair_addr;
  coef_addr_t                                  coef_addr;
  logic         [HistBanks-1:0]                hist_req;
  logic         [HistBanks-1:0]                hist_rvalid_unused;
  logic         [  PfbTaps-1:0]                proto_rvalid_unused;
  logic         [HistBanks-1:0][PairWidth-1:0] hist_rdata;
  ecc_event_t   [HistBanks-1:0]                hist_err;
  logic         [  PfbTaps-1:0]                proto_req;
  logic         [  PfbTaps-1:0]                proto_we;
  coef_addr_t                                  proto_addr;
  logic         [  PfbTaps-1:0][CoefWidth-1:0] proto_rdata;
  ecc_event_t   [  PfbTaps-1:0]                proto_err;
  lane_t                                       lane0;
  lane_t                                       lane1_q;
  lane_t                                       lane2_q;
  cplx16_t      [HistBanks-1:0]                half;
  cplx16_t      [  PfbTaps-1:0]                term;
  int unsigned                                 bank_sel;
  logic                                        dp_ded;
  logic                                        ecc_acc_q;
  logic                                        ecc_cur;
  logic         [  PfbTaps-1:0][CoefWidth-1:0] mac_coef;
  side_t                                       mac_side_in;
  logic                                        mac_valid;
  cplx18_t                                     mac_data;
  logic                                        mac_sat;
  side_t                                       mac_side;
  logic                                        ovf_acc_q;
  index_t                                      out_index_q;
  frame_flags_t                                out_flags_q;
  cplx18_t                                     out_data_q;
  logic                                        unused_scale;
  logic                                        ovf_cur;
  tbl_state_e                                  tbl_state_q;
  logic                                        tbl_hit;
  logic                                        tbl_hit_q;
  logic                                        tbl_write_q;
  logic         [         15:0]                tbl_index_q;
  logic         [CoefWidth-1:0]                tbl_wdata_q;
  logic                                        tbl_issue;
  logic                                        tbl_held;
  logic                                        tbl_in_range;
  logic         [          2:0]                tbl_tap;
  logic         [          2:0]                tbl_tap_q;
  logic                                        tbl_read_q;
  logic                                        tbl_in_range_q;
  logic                                        seen_q;
  index_t                                      last_index_q;
  logic                                        locked_q;
  logic                                        jump_allowed_q;
  logic                                        index_jump;

  // Pick the settings bank for each sample
  ebc_chan_cfg #(
      .PayloadWidth($bits(smp16_t))
  ) u_cfg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .time_i   (time_i),
      .sw_i     (sw_i),
      .valid_i  (in_valid_i),
      .index_i  (in_i.index),
      .payload_i(in_i),
      .valid_o  (cfg_valid),
      .payload_o(cfg_smp),
      .enable_o (cfg_enable),
      .log2n_o  (cfg_log2n),
      .scale_o  (cfg_scale)
  );

  // Register the chosen bank at the partition port. The select leaves its
  // last stage to this register, so the frame logic below starts at flops
  // and the sample keeps its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q  <= 1'b0;
      sel_enable_q <= 1'b0;
      sel_log2n_q  <= '0;
    end else begin
      sel_valid_q <= cfg_valid;
      if (cfg_valid) begin
        sel_enable_q <= cfg_enable;
        sel_log2n_q  <= cfg_log2n;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid) begin
      sel_smp_q <= cfg_smp;
    end
  end

  // Hold off the datapath until every RAM is cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &hist_init_done && &proto_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // Locate the sample in its frame
  assign len_mask = index_t'((32'd1 << sel_log2n_q) - 32'd1);
  assign branch = sel_smp_q.index & len_mask;
  assign first = branch == '0;
  assign odd = sel_smp_q.index[0];
  assign restart = sel_enable_q && (!prev_enable_q || prev_log2n_q != sel_log2n_q);
  assign smp_flags = sel_enable_q ? sel_smp_q.flags : '0;

  // Advance the frame state on the first sample of a frame
  always_comb begin
    bank_cur = bank_q;
    age_cur = age_q;
    hist_fill_cur = hist_fill_q;
    hist_delay_cur = hist_delay_q;
    cur_flags_cur = cur_flags_q | smp_flags;
    if (first) begin
      bank_cur = (bank_q == bank_t'(HistBanks - 1)) ? '0 : bank_q + 1'b1;
      cur_flags_cur = smp_flags;
      if (!sel_enable_q || restart) begin
        age_cur = '0;
        hist_fill_cur = '0;
        hist_delay_cur = '0;
      end else begin
        age_cur = (age_q == age_t'(RefillFrames)) ? age_q : age_q + 1'b1;
        hist_fill_cur = {hist_fill_q[HistBanks-2:0], cur_flags_q.fill};
        hist_delay_cur = {hist_delay_q[HistBanks-2:0], cur_flags_q.delay};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      age_q <= '0;
      prev_enable_q <= 1'b0;
      prev_log2n_q <= '0;
      hist_fill_q <= '0;
      hist_delay_q <= '0;
      cur_flags_q <= '0;
    end else if (sel_valid_q) begin
      bank_q <= bank_cur;
      age_q <= age_cur;
      hist_fill_q <= hist_fill_cur;
      hist_delay_q <= hist_delay_cur;
      cur_flags_q <= cur_flags_cur;
      if (first) begin
        prev_enable_q <= sel_enable_q;
        prev_log2n_q  <= sel_log2n_q;
      end
    end
  end

  // Keep the even sample until its pair is written
  always_ff @(posedge clk_i) begin
    if (sel_valid_q && !odd) begin
      even_data_q <= sel_smp_q.data;
    end
  end

  // Address the history pair and the prototype column
  assign pair_addr = pair_addr_t'(branch >> 1);
  assign coef_addr = coef_addr_t'(branch << (log2n_t'(MaxLog2N) - sel_log2n_q));

  // History, seven banks of sample pairs
  for (genvar bank = 0; bank < HistBanks; bank++) begin : gen_hist
    assign hist_req[bank] = sel_valid_q && init_done_q && (!odd || bank_cur == bank_t'(bank));

    ebc_ram_1p #(
        .DataWidth(PairWidth),
        .Depth    (Nmax / 2),
        .Group    (RamHistory)
    ) u_hist (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(hist_init_done[bank]),
        .req_i      (hist_req[bank]),
        .we_i       (odd),
        .addr_i     (pair_addr),
        .wdata_i    ({sel_smp_q.data, even_data_q}),
        .rvalid_o   (hist_rvalid_unused[bank]),
        .rdata_o    (hist_rdata[bank]),
        .err_o      (hist_err[bank])
    );
  end

  // Decode the table request at the port
  assign tbl_hit = tbl_req_i.req && tbl_req_i.table_id == TblPrototype &&
      tbl_req_i.streams[Stream] && init_done_q;

  // Register the request before it reaches the RAMs. The copy is cleared in
  // the ack cycle, because the port still holds the answered request then
  // and the copy would offer it again in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_hit_q   <= 1'b0;
      tbl_write_q <= 1'b0;
    end else begin
      tbl_hit_q <= tbl_hit && !tbl_rsp_o.ack;
      if (tbl_hit) begin
        tbl_write_q <= tbl_req_i.write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_hit) begin
      tbl_index_q <= tbl_req_i.index;
      tbl_wdata_q <= tbl_req_i.wdata[CoefWidth-1:0];
    end
  end

  // Prototype table, one RAM per tap
  assign tbl_issue = tbl_state_q == TblIdle && tbl_hit_q && !sel_valid_q;
  assign tbl_in_range = 32'(tbl_index_q) < TableDepth;
  assign tbl_tap = 3'(tbl_index_q >> MaxLog2N);
  assign proto_addr = sel_valid_q ? coef_addr : coef_addr_t'(tbl_index_q);

  for (genvar tap = 0; tap < PfbTaps; tap++) begin : gen_proto
    assign proto_req[tap] = (sel_valid_q && init_done_q) ||
        (tbl_issue && tbl_in_range && tbl_tap == 3'(tap));
    assign proto_we[tap] = !sel_valid_q && tbl_write_q;

    ebc_ram_1p #(
        .DataWidth(CoefWidth),
        .Depth    (Nmax),
        .Group    (RamPrototype),
        .Scrub    (1'b1)
    ) u_proto (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .inject_i    (inject_i),
        .init_done_o (proto_init_done[tap]),
        .req_i       (proto_req[tap]),
        .we_i        (proto_we[tap]),
        .addr_i      (proto_addr),
        .wdata_i     (tbl_wdata_q),
        .rvalid_o    (proto_rvalid_unused[tap]),
        .rdata_o     (proto_rdata[tap]),
        .err_o       (proto_err[tap]),
        .scrub_step_i(scrub_step_i)
    );
  end

  // Carry the sample while the RAMs read
  always_comb begin
    lane0.valid = sel_valid_q;
    lane0.ready = init_done_q;
    lane0.odd = odd;
    lane0.enable = sel_enable_q;
    lane0.first = first;
    lane0.age = age_cur;
    lane0.bank = bank_cur;
    lane0.refill = age_cur < age_t'(RefillFrames);
    lane0.fill = |hist_fill_cur || cur_flags_cur.fill;
    lane0.delay = |hist_delay_cur || cur_flags_cur.delay;
    lane0.index = sel_smp_q.index;
    lane0.data = sel_smp_q.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane1_q <= '0;
      lane2_q <= '0;
    end else begin
      lane1_q <= lane0;
      lane2_q <= lane1_q;
    end
  end

  // Order the history words from the oldest frame
  always_comb begin
    for (int unsigned bank = 0; bank < HistBanks; bank++) begin
      half[bank] = lane2_q.odd ? hist_rdata[bank][PairWidth-1:PairWidth/2] :
          hist_rdata[bank][PairWidth/2-1:0];
    end
    for (int unsigned tap = 0; tap < HistBanks; tap++) begin
      bank_sel = 32'(lane2_q.bank) + tap;
      if (bank_sel >= HistBanks) begin
        bank_sel -= HistBanks;
      end
      term[tap] = half[bank_sel];
      if (!(lane2_q.enable && lane2_q.ready && 32'(lane2_q.age) + tap >= HistBanks)) begin
        term[tap] = '0;
      end
    end
    term[PfbTaps-1] = lane2_q.enable ? lane2_q.data : '0;
  end

  // Flag a frame whose reads met a double-bit error
  always_comb begin
    dp_ded = 1'b0;
    for (int unsigned bank = 0; bank < HistBanks; bank++) begin
      dp_ded |= hist_err[bank].ded;
    end
    for (int unsigned tap = 0; tap < PfbTaps; tap++) begin
      dp_ded |= proto_err[tap].ded;
    end
    dp_ded &= lane2_q.valid;
    ecc_cur = lane2_q.first ? dp_ded : (ecc_acc_q || dp_ded);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_acc_q <= 1'b0;
    end else if (lane2_q.valid) begin
      ecc_acc_q <= ecc_cur;
    end
  end

  // Gate the coefficients until the RAMs are cleared
  always_comb begin
    mac_side_in = '{
        index: lane2_q.index,
        first: lane2_q.first,
        refill: lane2_q.refill,
        fill: lane2_q.fill,
        delay: lane2_q.delay,
        ecc: ecc_cur
    };
    for (int unsigned tap = 0; tap < PfbTaps; tap++) begin
      mac_coef[tap] = lane2_q.ready ? proto_rdata[tap] : '0;
    end
  end

  // The tree registers its operands, so its inputs come straight from the read stage
  ebc_mac_tree #(
      .Taps     (PfbTaps),
      .sample_t (cplx16_t),
      .CoefWidth(CoefWidth),
      .result_t (cplx18_t),
      .Shift    (PfbShift),
      .SideWidth($bits(side_t))
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (lane2_q.valid),
      .zero_i     (1'b0),
      .sample_i   (term),
      .coef_i     (mac_coef),
      .side_i     (mac_side_in),
      .valid_o    (mac_valid),
      .data_o     (mac_data),
      .saturated_o(mac_sat),
      .side_o     (mac_side)
  );

  // Collect saturation over the frame
  assign ovf_cur = mac_side.first ? mac_sat : (ovf_acc_q || mac_sat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_acc_q   <= 1'b0;
      out_valid_o <= 1'b0;
      out_index_q <= '0;
      out_flags_q <= '0;
    end else begin
      out_valid_o <= mac_valid;
      if (mac_valid) begin
        ovf_acc_q <= ovf_cur;
        out_index_q <= mac_side.index;
        out_flags_q <= '{
            ecc: mac_side.ecc,
            overflow: ovf_cur,
            delay: mac_side.delay,
            fill: mac_side.fill,
            refill: mac_side.refill
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mac_valid) begin
      out_data_q <= mac_data;
    end
  end

  assign out_o = '{index: out_index_q, flags: out_flags_q, data: out_data_q};

  // Settings other than the length are not used here
  assign unused_scale = ^cfg_scale;

  // Report RAM errors with the bank or tap in the upper address bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_o <= '0;
    end else begin
      ecc_o <= '0;
      for (int bank = HistBanks - 1; bank >= 0; bank--) begin
        if (hist_err[bank].sec || hist_err[bank].ded) begin
          ecc_o[0].sec  <= hist_err[bank].sec;
          ecc_o[0].ded  <= hist_err[bank].ded;
          ecc_o[0].addr <= 20'(hist_err[bank].addr) | (20'(bank) << PairAddrWidth);
        end
      end
      for (int tap = PfbTaps - 1; tap >= 0; tap--) begin
        if (proto_err[tap].sec || proto_err[tap].ded) begin
          ecc_o[1].sec  <= proto_err[tap].sec;
          ecc_o[1].ded  <= proto_err[tap].ded;
          ecc_o[1].addr <= 20'(proto_err[tap].addr) | (20'(tap) << MaxLog2N);
        end
      end
    end
  end

  // Serve the prototype table in free RAM cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TblIdle;
      tbl_tap_q <= '0;
      tbl_read_q <= 1'b0;
      tbl_in_range_q <= 1'b0;
      tbl_rsp_o <= '0;
    end else begin
      // Clear the whole answer between acks, because the stream ORs the answers
      // of its three tables into one
      tbl_rsp_o <= '0;
      unique case (tbl_state_q)
        TblIdle: begin
          if (tbl_issue) begin
            tbl_state_q <= TblWait;
            tbl_tap_q <= tbl_tap;
            tbl_read_q <= !tbl_write_q;
            tbl_in_range_q <= tbl_in_range;
          end
        end
        TblWait: begin
          tbl_state_q <= TblRespond;
        end
        TblRespond: begin
          tbl_state_q <= TblDone;
          tbl_rsp_o.ack <= 1'b1;
          tbl_rsp_o.ded <= 1'b0;
          tbl_rsp_o.rdata <= '0;
          if (tbl_read_q && tbl_in_range_q) begin
            tbl_rsp_o.ded   <= proto_err[tbl_tap_q].ded;
            tbl_rsp_o.rdata <= 32'($signed(proto_rdata[tbl_tap_q]));
          end
        end
        TblDone: begin
          tbl_state_q <= TblIdle;
        end
        default: begin
          tbl_state_q <= TblIdle;
        end
      endcase
    end
  end

  // Track the input order for the checks below. A relock moves the count
  // while every stream is stopped, so one jump between stopped samples is
  // allowed after the time base loses its lock, until the stream runs again.
  // The lock that follows reset allows none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      last_index_q <= '0;
      locked_q <= 1'b0;
      jump_allowed_q <= 1'b0;
    end else begin
      locked_q <= time_i.locked;
      if (locked_q && !time_i.locked) begin
        jump_allowed_q <= 1'b1;
      end else if (sel_valid_q && (sel_enable_q || index_jump)) begin
        jump_allowed_q <= 1'b0;
      end
      if (sel_valid_q) begin
        seen_q <= 1'b1;
        last_index_q <= sel_smp_q.index;
      end
    end
  end

  assign index_jump = seen_q && sel_smp_q.index != last_index_q + 1'b1;

  // Check that an issue serves the request that the port still holds
  assign tbl_held = tbl_hit && tbl_req_i.write == tbl_write_q && tbl_req_i.index == tbl_index_q &&
      tbl_req_i.wdata[CoefWidth-1:0] == tbl_wdata_q;

  `EBC_ASSERT_INIT(max_log2n_range_a, MaxLog2N >= Log2NMin && MaxLog2N <= Log2NLimit)
  `EBC_ASSERT_INIT(stream_range_a, Stream < MaxStreams)
  `EBC_ASSERT_KNOWN(in_valid_known_a, in_valid_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tbl_req_known_a, tbl_req_i.req, clk_i, rst_ni)
  `EBC_ASSERT(index_step_a, !(sel_valid_q && index_jump) || (jump_allowed_q && !sel_enable_q),
              clk_i, rst_ni)
  `EBC_ASSERT(
      log2n_build_a,
      !(sel_valid_q && sel_enable_q) || (sel_log2n_q >= log2n_t'(Log2NMin) && sel_log2n_q <= log2n_t'(MaxLog2N)),
      clk_i, rst_ni)
  `EBC_ASSERT_HANDSHAKE(tbl_handshake_a, tbl_hit, tbl_rsp_o.ack, tbl_req_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(tbl_ack_idle_a, tbl_rsp_o.ack && tbl_state_q != TblDone, clk_i, rst_ni)
  `EBC_ASSERT(tbl_issue_held_a, !tbl_issue || tbl_held, clk_i, rst_ni)
  `EBC_ASSERT(tbl_no_issue_after_ack_a, tbl_rsp_o.ack |=> !tbl_issue, clk_i, rst_ni)
  `EBC_COVER(tbl_request_after_ack_c, tbl_rsp_o.ack ##1 tbl_hit, clk_i, rst_ni)
  `EBC_COVER(tbl_wait_datapath_c, tbl_state_q == TblIdle && tbl_hit_q && sel_valid_q, clk_i, rst_ni)

endmodule
