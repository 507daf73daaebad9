// Packetizer region proof harness

module packetizer_region_formal #(
    parameter int unsigned NumStreams      = 2,
    parameter int unsigned SlotWidth       = 3,
    parameter int unsigned SizeWidth       = 2,
    parameter int unsigned WordBits        = 256,
    parameter int unsigned DescriptorDepth = 2
) (
    input logic                  clk,
    input logic                  enable,
    input logic                  slot,
    input logic [NumStreams-1:0] valid,
    input logic [NumStreams-1:0] first,
    input logic [NumStreams-1:0] last,
    input logic [NumStreams-1:0] half,
    input logic                  init_end,
    input logic                  read_go,
    input logic                  pop_go
);

  import ebc_pkg::*;

  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned OrderIndexWidth = $clog2(2 * NumStreams);
  localparam int unsigned CountWidth = $clog2(ChunkChannels + 1);
  localparam int unsigned HalfBits = WordBits / 2;
  localparam int unsigned Words = 4;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned IndexWidth = 4;
  localparam int unsigned NumberWidth = 3;
  localparam int unsigned AgeBound = 10;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [NumberWidth-1:0] number_t;

  logic                                              started_q = 1'b0;
  logic                                              rst_n;
  logic           [NumStreams-1:0]                   half_open_q;
  logic           [NumStreams-1:0][    WordBits-1:0] word;
  logic           [NumStreams-1:0][    HalfBits-1:0] half_word;
  logic           [NumStreams-1:0][  CountWidth-1:0] expected;
  logic           [NumStreams-1:0][   SizeWidth-1:0] size;
  logic           [NumStreams-1:0]                   start;
  logic           [NumStreams-1:0]                   take;
  logic           [NumStreams-1:0]                   close;
  logic           [NumStreams-1:0]                   abort;
  logic           [NumStreams-1:0]                   cancel;
  logic           [NumStreams-1:0]                   waiting_q;
  logic           [NumStreams-1:0]                   closed_over;
  logic           [NumStreams-1:0]                   region_closing;
  logic           [             4:0]                 entry_age_q        [2*NumStreams];
  logic           [NumStreams-1:0]                   over_q;
  logic           [OrderIndexWidth-1:0]              over_entry_q       [NumStreams];
  logic           [NumStreams-1:0]                   region_open;
  logic           [NumStreams-1:0]                   region_granted;
  logic           [NumStreams-1:0][  CountWidth-1:0] region_count;
  logic           [NumStreams-1:0]                   region_aged;
  logic           [NumStreams-1:0]                   region_refused;
  logic                                              pick_valid;
  logic           [ StreamWidth-1:0]                 pick_stream;
  logic                                              pick_void;
  logic           [   SlotWidth-1:0]                 pick_addr;
  logic           [OrderIndexWidth-1:0]              pick_entry;
  logic           [             1:0]                 header_valid_q;
  logic           [ StreamWidth-1:0]                 header_stream_q    [2];
  logic                                              header_void_q      [2];
  logic           [   SlotWidth-1:0]                 header_addr_q      [2];
  logic           [OrderIndexWidth-1:0]              header_entry_q     [2];
  number_t                                           header_number_q    [2];
  logic           [    OutWidth-1:0]                 header_word;
  ecc_inject_t                                       inject;
  logic                                              init_done;
  ecc_event_t                                        ecc;
  logic                                              desc_valid;
  logic                                              desc_next_valid;
  logic                                              next_promised_q;
  logic                                              desc_pop;
  logic           [     SlotWidth:0]                 skip_q;
  logic                                              skip_due;
  logic                                              desc_next_void;
  logic                                              desc_void;
  logic           [   SizeWidth-1:0]                 desc_size;
  logic                                              read_en;
  logic           [     SlotWidth:0]                 read_free;
  logic                                              read_valid;
  logic           [    OutWidth-1:0]                 read_data;
  logic           [NumStreams-1:0]                   drop;

  number_t                                           number_q           [NumStreams];
  logic           [           2:0]                   words_q            [NumStreams];
  number_t                                           closed_number_q    [NumStreams];
  logic                                              open_chosen_q      [NumStreams];
  index_t                                            alloc_count_q;
  index_t                                            desc_count_q;
  index_t                                            chosen;
  logic                                              chosen_alloc_q;
  logic                                              chosen_closed_q;
  logic                                              chosen_whole_q;
  logic           [ StreamWidth-1:0]                 chosen_stream_q;
  number_t                                           chosen_number_q;
  logic                                              chosen_half_q;
  logic           [   SizeWidth-1:0]                 chosen_size_q;
  logic                                              reading_q;
  logic                                              reading_chosen_q;
  logic           [   SizeWidth-1:0]                 read_left_q;
  logic           [   SizeWidth-1:0]                 read_beat_q;
  logic           [             1:0]                 check_valid_q;
  logic           [   SizeWidth-1:0]                 check_beat_q       [2];
  logic           [    OutWidth-1:0]                 expected_beat;
  index_t         [  2*NumStreams-1:0]                 entry_alloc_q;
  logic           [  2*NumStreams-1:0]                 entry_closed_q;
  logic           [  2*NumStreams-1:0]                 entry_void_q;
  logic           [OrderIndexWidth:0]                occupancy;
  index_t                                            pending;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Pick the tracked packet from the free initial state
  always_ff @(posedge clk) chosen <= chosen;

  // Name each word by stream, packet number and place in its packet
  function automatic tag_t word_tag(int stream, number_t number, logic [2:0] place);
    return {1'b0, StreamWidth'(stream), number, place};
  endfunction

  function automatic logic [OutWidth-1:0] beat_data(logic [StreamWidth-1:0] stream,
                                                     number_t number, logic half_format,
                                                     logic [SizeWidth-1:0] beat);
    logic [OutWidth-1:0] data;
    data = '0;
    if (beat == '0) begin
      data[TagWidth-1:0] = {1'b1, stream, number, 3'd0};
    end else if (half_format) begin
      for (int place = 0; place < 4; place++) begin
        data[place*HalfBits+:TagWidth] = word_tag(int'(stream), number, 3'(4 * (beat - 1) + place));
      end
    end else begin
      for (int place = 0; place < 2; place++) begin
        data[place*WordBits+:TagWidth] = word_tag(int'(stream), number, 3'(2 * (beat - 1) + place));
      end
    end
    return data;
  endfunction

  // Drive each stream's words, four to a packet, at the latched width
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    number_t    number;
    logic [2:0] place;

    assign number = start[s] ? number_q[s] + 1'b1 : number_q[s];
    assign place = start[s] ? 3'd0 : words_q[s];
    assign word[s] = WordBits'(word_tag(s, number, place));
    assign half_word[s] = HalfBits'(word_tag(s, number, place));
    assign expected[s] = CountWidth'(Words);
    assign size[s] = half[s] ? SizeWidth'(2) : SizeWidth'(3);

    // Decide as the packetizer does, from the region's status
    ebc_packetizer_decide #(
        .CountWidth(CountWidth)
    ) u_decide (
        .valid_i   (valid[s]),
        .first_i   (first[s]),
        .last_i    (last[s]),
        .enable_i  (enable),
        .ready_i   (init_done),
        .slot_i    (slot),
        .open_i    (region_open[s]),
        .granted_i (region_granted[s]),
        .count_i   (region_count[s]),
        .expected_i(expected[s]),
        .aged_i    (region_aged[s]),
        .refused_i (region_refused[s]),
        .start_o   (start[s]),
        .take_o    (take[s]),
        .close_o   (close[s]),
        .abort_o   (abort[s]),
        .cancel_o  (cancel[s])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_open_q[s] <= 1'b0;
        number_q[s] <= '0;
        words_q[s] <= '0;
        closed_number_q[s] <= '0;
        waiting_q[s] <= 1'b0;
      end else begin
        if (start[s]) begin
          half_open_q[s] <= half[s];
          number_q[s] <= number;
          words_q[s] <= 3'd1;
        end else if (take[s]) begin
          words_q[s] <= words_q[s] + 1'b1;
        end
        if ((close[s] || abort[s]) && !closed_over[s]) begin
          closed_number_q[s] <= number_q[s];
          waiting_q[s] <= 1'b1;
        end else if (pick_valid && pick_stream == StreamWidth'(s)) begin
          waiting_q[s] <= 1'b0;
        end
      end
    end

    // Close as void over the stream's waiting header
    assign closed_over[s] = (close[s] || abort[s]) && waiting_q[s] &&
        !(pick_valid && pick_stream == StreamWidth'(s));
  end

  // Write each header two cycles after its pick, as the packetizer does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= '0;
    end else begin
      header_valid_q <= {header_valid_q[0], pick_valid};
    end
  end

  always_ff @(posedge clk) begin
    header_stream_q[0] <= pick_stream;
    header_void_q[0]   <= pick_void;
    header_addr_q[0]   <= pick_addr;
    header_entry_q[0]  <= pick_entry;
    header_number_q[0] <= closed_number_q[pick_stream];
    header_stream_q[1] <= header_stream_q[0];
    header_void_q[1]   <= header_void_q[0];
    header_addr_q[1]   <= header_addr_q[0];
    header_entry_q[1]  <= header_entry_q[0];
    header_number_q[1] <= header_number_q[0];
  end

  assign header_word = beat_data(header_stream_q[1], header_number_q[1], 1'b0, '0);

  // End the RAM clear at a free cycle
  always_comb begin
    inject = '0;
    inject.enable = init_end;
  end

  ebc_packetizer_region #(
      .NumStreams     (NumStreams),
      .SlotWidth      (SlotWidth),
      .SizeWidth      (SizeWidth),
      .WordBits       (WordBits),
      .HalfWords      (1'b1),
      .DescriptorDepth(DescriptorDepth)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .slot_i         (slot),
      .valid_i        (valid),
      .first_i        (first),
      .last_i         (last),
      .half_i         (half),
      .half_open_i    (half_open_q),
      .word_i         (word),
      .half_word_i    (half_word),
      .expected_i     (expected),
      .size_i         (size),
      .open_o         (region_open),
      .granted_o      (region_granted),
      .count_o        (region_count),
      .aged_o         (region_aged),
      .refused_o      (region_refused),
      .closing_valid_o(region_closing),
      .pick_valid_o   (pick_valid),
      .pick_stream_o  (pick_stream),
      .pick_void_o    (pick_void),
      .pick_addr_o    (pick_addr),
      .pick_entry_o   (pick_entry),
      .header_valid_i (header_valid_q[1]),
      .header_stream_i(header_stream_q[1]),
      .header_void_i  (header_void_q[1]),
      .header_addr_i  (header_addr_q[1]),
      .header_entry_i (header_entry_q[1]),
      .header_word_i  (header_word),
      .inject_i       (inject),
      .init_done_o    (init_done),
      .ecc_o          (ecc),
      .desc_valid_o   (desc_valid),
      .desc_next_valid_o(desc_next_valid),
      .desc_next_void_o(desc_next_void),
      .desc_pop_i     (desc_pop),
      .desc_void_o    (desc_void),
      .desc_size_o    (desc_size),
      .read_en_i      (read_en),
      .read_free_i    (read_free),
      .read_valid_o   (read_valid),
      .read_data_o    (read_data),
      .drop_o         (drop)
  );

  // Read packets as the output does: pop a void one at any time and free its
  // beats once the reads ahead of it have issued, read the others beat by beat
  // with free stalls
  assign desc_pop = desc_valid && pop_go &&
      (desc_void || !reading_q || (read_en && read_left_q == 1));
  assign read_en = reading_q && read_go;
  assign skip_due = !reading_q || (read_en && read_left_q == 1);
  assign read_free = (SlotWidth + 1)'(read_en) + (skip_due ? skip_q : '0);

  // Hold the skipped beats and the promise of an entry behind the popped head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
      next_promised_q <= 1'b0;
    end else begin
      skip_q <= (skip_due ? '0 : skip_q) +
          ((desc_pop && desc_void) ? (SlotWidth + 1)'(desc_size) : '0);
      next_promised_q <= desc_pop && desc_next_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      reading_chosen_q <= 1'b0;
      read_left_q <= '0;
      read_beat_q <= '0;
      check_valid_q <= '0;
    end else begin
      if (read_en) begin
        read_left_q <= read_left_q - 1'b1;
        read_beat_q <= read_beat_q + 1'b1;
        if (read_left_q == 1) begin
          reading_q <= 1'b0;
        end
      end
      if (desc_pop && !desc_void) begin
        reading_q <= 1'b1;
        reading_chosen_q <= desc_count_q == chosen;
        read_left_q <= desc_size;
        read_beat_q <= '0;
      end
      check_valid_q <= {check_valid_q[0],
                        read_en && reading_chosen_q && dut.read_addr == dut.u_ram.kept_addr};
    end
  end

  always_ff @(posedge clk) begin
    check_beat_q[0] <= read_beat_q;
    check_beat_q[1] <= check_beat_q[0];
  end

  // Follow the chosen packet from its space to its descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
      desc_count_q <= '0;
      chosen_alloc_q <= 1'b0;
      chosen_closed_q <= 1'b0;
      chosen_whole_q <= 1'b0;
      chosen_stream_q <= '0;
      chosen_number_q <= '0;
      chosen_half_q <= 1'b0;
      chosen_size_q <= '0;
      for (int s = 0; s < int'(NumStreams); s++) begin
        open_chosen_q[s] <= 1'b0;
      end
      entry_alloc_q <= '0;
      entry_closed_q <= '0;
      entry_void_q <= '0;
    end else begin
      if (dut.alloc_any && dut.alloc_fits) begin
        alloc_count_q <= alloc_count_q + 1'b1;
        entry_alloc_q[dut.order_tail_index] <= alloc_count_q;
        entry_closed_q[dut.order_tail_index] <= 1'b0;
        if (alloc_count_q == chosen) begin
          chosen_alloc_q <= 1'b1;
          chosen_closed_q <= 1'b0;
          chosen_stream_q <= dut.alloc_stream;
          chosen_number_q <= number_q[dut.alloc_stream];
          chosen_half_q <= half_open_q[dut.alloc_stream];
          chosen_size_q <= half_open_q[dut.alloc_stream] ? SizeWidth'(2) : SizeWidth'(3);
          open_chosen_q[dut.alloc_stream] <= 1'b1;
        end
      end
      for (int s = 0; s < int'(NumStreams); s++) begin
        if (close[s] || abort[s]) begin
          entry_closed_q[dut.entry_q[s]] <= 1'b1;
          entry_void_q[dut.entry_q[s]] <= !(close[s] && words_q[s] == 3'(Words - 1)) ||
              closed_over[s];
        end
        if (open_chosen_q[s] && (close[s] || abort[s])) begin
          open_chosen_q[s] <= 1'b0;
          chosen_closed_q <= 1'b1;
          chosen_whole_q <= close[s] && words_q[s] == 3'(Words - 1) && !closed_over[s];
        end
      end

      // A packet dropped in the cycle of its grant closes void at once
      if (dut.alloc_any && dut.alloc_fits && cancel[dut.alloc_stream]) begin
        entry_closed_q[dut.order_tail_index] <= 1'b1;
        entry_void_q[dut.order_tail_index] <= 1'b1;
        if (alloc_count_q == chosen) begin
          open_chosen_q[dut.alloc_stream] <= 1'b0;
          chosen_closed_q <= 1'b1;
          chosen_whole_q <= 1'b0;
        end
      end
      if (desc_pop) begin
        desc_count_q <= desc_count_q + 1'b1;
      end
    end
  end

  assign expected_beat = beat_data(chosen_stream_q, chosen_number_q, chosen_half_q,
                                   check_beat_q[1]);

  // Keep a beat from finishing before its packet has space or before the
  // stream's last beat was written. At full size a beat takes 32 words, far
  // longer than either wait.
  for (genvar s = 0; s < NumStreams; s++) begin : g_rate
    always_comb begin
      if (started_q) begin
        assume (!(take[s] && dut.g_stream[s].beat_done && !dut.granted_q[s]));
        assume (!(take[s] && dut.g_stream[s].beat_done && dut.hold_valid_q[s] &&
                  !dut.hold_grant[s]));
      end
    end
  end

  always_comb begin
    if (started_q) begin
      // Check that an entry offered behind a popped head is the next head
      assert (!next_promised_q || desc_valid);
      assert (!desc_next_valid || desc_valid);
      assert (!desc_next_valid || desc_next_void == dut.desc_mem_q[dut.desc_rd_ptr_q ^ 1'b1][SizeWidth]);

      // Check descriptors leave in the order of their space, whole or void
      if (desc_valid && desc_count_q == chosen) begin
        assert (chosen_alloc_q && chosen_closed_q);
        assert (desc_size == chosen_size_q);
        assert (desc_void == !chosen_whole_q);
      end

      // Hold the order queue and the descriptor FIFO to the packets given space
      assert (occupancy <= (OrderIndexWidth + 1)'(2 * NumStreams));
      assert (dut.desc_level_q <= 2'(DescriptorDepth));
      assert (dut.desc_wr_ptr_q == (dut.desc_rd_ptr_q ^
                                              dut.desc_level_q[0]));
      assert (alloc_count_q == desc_count_q + index_t'(dut.desc_level_q) +
              index_t'(occupancy));
      for (int i = 0; i < 2 * int'(NumStreams); i++) begin
        if (i < int'(occupancy)) begin
          assert (entry_alloc_q[OrderIndexWidth'(dut.order_head_q + i)] ==
                  desc_count_q + index_t'(dut.desc_level_q) + index_t'(i));
        end
      end

      // Keep the chosen packet's size, end and void flag wherever it waits
      if ((chosen - desc_count_q) < pending) begin
        assert (chosen_alloc_q);
      end
      for (int j = 0; j < int'(DescriptorDepth); j++) begin
        if (j < int'(dut.desc_level_q) && desc_count_q + index_t'(j) == chosen) begin
          assert (chosen_closed_q);
          assert (dut.desc_mem_q[dut.desc_rd_ptr_q ^ 1'(j)] ==
                  {!chosen_whole_q, chosen_size_q});
        end
      end
      for (int e = 0; e < 2 * int'(NumStreams); e++) begin
        if (OrderIndexWidth'(e - int'(dut.order_head_q)) < occupancy) begin
          if (entry_alloc_q[e] == chosen) begin
            assert (dut.order_size_q[e] == chosen_size_q);
            assert (entry_closed_q[e] == chosen_closed_q);
            assert (!entry_closed_q[e] || entry_void_q[e] == !chosen_whole_q);
          end
          if (dut.order_done_q[e]) begin
            assert (entry_closed_q[e] && dut.order_void_q[e] == entry_void_q[e]);
          end
        end
      end

      // Tie each stream's open packet to the harness and to its order entry
      for (int s = 0; s < int'(NumStreams); s++) begin
        assert (!(take[s] && first[s]));
        assert (!dut.alloc_req_q[s] || (dut.open_q[s] && !dut.granted_q[s]));
        assert (!dut.granted_q[s] || dut.open_q[s]);
        if (dut.open_q[s]) begin
          assert (dut.size_q[s] == (half_open_q[s] ? SizeWidth'(2) : SizeWidth'(3)));
          assert (dut.count_q[s] <= CountWidth'(Words));
          assert (dut.count_q[s] == CountWidth'(words_q[s]));
          assert (dut.position_q[s] == (half_open_q[s] ? 2'(words_q[s]) : {1'b0, words_q[s][0]}));
          assert (dut.granted_q[s] || dut.count_q[s] < (half_open_q[s] ? CountWidth'(4) :
                                                          CountWidth'(2)));
        end
        assert (open_chosen_q[s] == (dut.granted_q[s] && entry_alloc_q[dut.entry_q[s]] == chosen));
      end
`ifdef REGION_OVERRUN
      // Check every closed entry completes within the bound, and one closed
      // over a waiting header completes as void in the next cycle
      for (int e = 0; e < 2 * int'(NumStreams); e++) begin
        assert (entry_age_q[e] <= AgeBound);
      end
      for (int s = 0; s < int'(NumStreams); s++) begin
        if (over_q[s]) begin
          assert (dut.order_done_q[over_entry_q[s]] && dut.order_void_q[over_entry_q[s]]);
        end
      end
`endif

`ifdef REGION_DATA
      // Check every beat read of the chosen packet is its own, in its place
      if (check_valid_q[1]) begin
        assert (read_valid && read_data == expected_beat);
      end
`endif
    end
  end

  assign occupancy = dut.order_tail_q - dut.order_head_q;

`ifdef REGION_OVERRUN
  // Count the cycles each closed entry waits to complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= '0;
      for (int e = 0; e < 2 * int'(NumStreams); e++) begin
        entry_age_q[e] <= '0;
      end
      for (int s = 0; s < int'(NumStreams); s++) begin
        over_entry_q[s] <= '0;
      end
    end else begin
      for (int e = 0; e < 2 * int'(NumStreams); e++) begin
        if (OrderIndexWidth'(e - int'(dut.order_head_q)) < occupancy && entry_closed_q[e] &&
            !dut.order_done_q[e]) begin
          entry_age_q[e] <= entry_age_q[e] + 1'b1;
        end else begin
          entry_age_q[e] <= '0;
        end
      end
      over_q <= closed_over;
      for (int s = 0; s < int'(NumStreams); s++) begin
        over_entry_q[s] <= dut.entry_q[s];
      end
    end
  end
`endif
  assign pending = alloc_count_q - desc_count_q;

  // Give every order entry in flight one holder: an open packet, a closed one
  // waiting for its pick, a header on its way, or the header write
  localparam int unsigned Holders = 2 * NumStreams + 3;

  logic           [Holders-1:0]                      holder_valid;
  logic           [Holders-1:0]                      holder_closed;
  logic           [Holders-1:0]                      holder_void;
  logic           [Holders-1:0][OrderIndexWidth-1:0] holder_entry;
  logic                                              held;

  always_comb begin
    for (int s = 0; s < int'(NumStreams); s++) begin
      holder_valid[s] = dut.granted_q[s];
      holder_closed[s] = 1'b0;
      holder_void[s] = 1'b0;
      holder_entry[s] = dut.entry_q[s];
      holder_valid[NumStreams+s] = dut.closing_valid_q[s];
      holder_closed[NumStreams+s] = 1'b1;
      holder_void[NumStreams+s] = dut.closing_q[s].void_packet;
      holder_entry[NumStreams+s] = dut.closing_q[s].entry;
    end
    for (int stage = 0; stage < 2; stage++) begin
      holder_valid[2*NumStreams+stage] = header_valid_q[stage];
      holder_closed[2*NumStreams+stage] = 1'b1;
      holder_void[2*NumStreams+stage] = header_void_q[stage];
      holder_entry[2*NumStreams+stage] = header_entry_q[stage];
    end
    holder_valid[2*NumStreams+2] = dut.write_valid_q && dut.write_header_q;
    holder_closed[2*NumStreams+2] = 1'b1;
    holder_void[2*NumStreams+2] = dut.write_void_q;
    holder_entry[2*NumStreams+2] = dut.write_entry_q;
  end

  always_comb begin
    if (started_q) begin
      assert (waiting_q == dut.closing_valid_q);
      assert (region_closing == dut.closing_valid_q);

      // Keep a holder for every closed entry that has not completed
      for (int e = 0; e < 2 * int'(NumStreams); e++) begin
        if (OrderIndexWidth'(e - int'(dut.order_head_q)) < occupancy && entry_closed_q[e] &&
            !dut.order_done_q[e]) begin
          held = 1'b0;
          for (int h = NumStreams; h < int'(Holders); h++) begin
            held = held || (holder_valid[h] && holder_entry[h] == OrderIndexWidth'(e));
          end
          assert (held);
        end
      end

      for (int h = 0; h < int'(Holders); h++) begin
        if (holder_valid[h]) begin
          assert (OrderIndexWidth'(holder_entry[h] - OrderIndexWidth'(dut.order_head_q)) <
                  occupancy);
          assert (!dut.order_done_q[holder_entry[h]]);
          assert (entry_closed_q[holder_entry[h]] == holder_closed[h]);
          assert (!holder_closed[h] || entry_void_q[holder_entry[h]] == holder_void[h]);
          for (int other = h + 1; other < int'(Holders); other++) begin
            assert (!holder_valid[other] || holder_entry[other] != holder_entry[h]);
          end
        end
      end
    end
  end

endmodule
