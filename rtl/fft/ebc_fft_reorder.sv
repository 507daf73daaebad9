// FFT reorder buffer

module ebc_fft_reorder #(
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ebc_pkg::ecc_inject_t  inject_i,
    output logic                  init_done_o,
    output ebc_pkg::ecc_event_t   err_o,
    input  logic                  valid_i,
    input  ebc_pkg::cplx18_t      data_i,
    input  ebc_pkg::frame_flags_t flags_i,
    input  ebc_pkg::index_t       tag_i,
    input  logic                  enable_i,
    input  ebc_pkg::log2n_t       log2n_i,
    input  logic                  locked_i,
    output logic                  out_valid_o,
    output ebc_pkg::bin18_t       out_o,
    output logic                  overflow_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Nmax = 1 << MaxLog2N;
  localparam int unsigned BlockBits = Log2NMin;
  localparam int unsigned RecordBits = MaxLog2N - BlockBits + 1;
  localparam int unsigned Records = 1 << RecordBits;

  typedef logic [MaxLog2N-1:0] addr_t;
  typedef logic [RecordBits-1:0] record_t;

  // Length and enable of every 256-sample block
  typedef struct packed {
    logic   enable;
    log2n_t log2n;
  } block_cfg_t;

  // Write on its way to the RAM
  typedef struct packed {
    logic    valid;
    logic    bank;
    addr_t   addr;
    cplx18_t data;
  } write_t;

  // Read on its way to the RAM
  typedef struct packed {
    logic         valid;
    logic         read;
    logic         first;
    logic         bank;
    index_t       frame;
    logic [12:0]  channel;
    frame_flags_t flags;
    addr_t        addr;
    log2n_t       log2n;
  } read_t;

  block_cfg_t   [Records-1:0] block_cfg_q;
  frame_flags_t [Records-1:0] frame_flags_q;
  logic                       bank_q;
  logic                       bank_cur;
  index_t                     len_mask;
  index_t                     position;
  addr_t                      base;
  addr_t                      reversed;
  frame_flags_t               flags_acc_q;
  frame_flags_t               flags_cur;
  write_t                     write0;
  write_t                     write1_q;
  write_t                     write2_q;
  write_t                     write3_q;
  index_t                     read_tag;
  block_cfg_t                 read_cfg;
  logic                       read1_valid_q;
  logic                       read1_bank_q;
  index_t                     read1_tag_q;
  block_cfg_t                 read1_cfg_q;
  index_t                     read1_mask;
  index_t                     slot;
  read_t                      read2_q;
  index_t                     read2_mask;
  index_t                     bin;
  read_t                      read3_q;
  read_t                      read4_q;
  read_t                      read5_q;
  logic         [        1:0] ram_init_done;
  logic         [        1:0] ram_req;
  logic         [        1:0] ram_we;
  addr_t        [        1:0] ram_addr;
  cplx18_t      [        1:0] ram_rdata;
  ecc_event_t   [        1:0] ram_err;
  logic         [        1:0] ram_rvalid_unused;
  logic                       init_done;
  logic                       ecc_acc_q;
  logic                       ecc_cur;
  logic                       read_ded;
  logic                       unused_read;
  index_t                     out_frame_q;
  logic         [       12:0] out_channel_q;
  frame_flags_t               out_flags_q;
  cplx18_t                    out_data_q;
  logic                       seen_q;
  index_t                     last_tag_q;
  logic                       locked_q;
  logic                       jump_allowed_q;
  logic                       tag_jump;

  // Record of the 256-sample block that holds a tag
  function automatic record_t record(logic bank, addr_t tag);
    return record_t'({bank, tag} >> BlockBits);
  endfunction

  assign init_done = &ram_init_done;
  assign init_done_o = init_done;

  // Start a new bank every Nmax samples
  assign bank_cur = (tag_i[MaxLog2N-1:0] == '0) ? !bank_q : bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (valid_i) begin
      bank_q <= bank_cur;
    end
  end

  // Write each bin at its bit-reversed place in the frame
  assign len_mask = index_t'((32'd1 << log2n_i) - 32'd1);
  assign position = tag_i & len_mask;
  assign base = addr_t'(tag_i & ~len_mask);

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < MaxLog2N; bit_index++) begin
      reversed[bit_index] = tag_i[MaxLog2N-1-bit_index];
    end
  end

  always_comb begin
    write0.valid = valid_i;
    write0.bank  = bank_cur;
    write0.addr  = base | (reversed >> (log2n_t'(MaxLog2N) - log2n_i));
    write0.data  = data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write1_q <= '0;
      write2_q <= '0;
      write3_q <= '0;
    end else begin
      write1_q <= write0;
      write2_q <= write1_q;
      write3_q <= write2_q;
    end
  end

  // Record the settings and the flags of each frame
  assign flags_cur = (position == '0) ? flags_i : (flags_acc_q | flags_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_acc_q   <= '0;
      block_cfg_q   <= '0;
      frame_flags_q <= '0;
    end else if (valid_i) begin
      flags_acc_q <= flags_cur;
      if (tag_i[BlockBits-1:0] == '0) begin
        block_cfg_q[record(bank_cur, addr_t'(tag_i))] <= '{enable: enable_i, log2n: log2n_i};
      end
      if (position == len_mask) begin
        frame_flags_q[record(bank_cur, base)] <= flags_cur;
      end
    end
  end

  // Read the frame written Nmax samples ago from the other bank
  assign read_tag = tag_i - index_t'(Nmax);
  assign read_cfg = block_cfg_q[record(!bank_cur, addr_t'(read_tag))];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q <= 1'b0;
      read1_bank_q  <= 1'b0;
      read1_tag_q   <= '0;
      read1_cfg_q   <= '0;
    end else begin
      read1_valid_q <= valid_i;
      read1_bank_q  <= !bank_cur;
      read1_tag_q   <= read_tag;
      read1_cfg_q   <= read_cfg;
    end
  end

  // Map the output slot to its kept channel, one in eight slots is idle
  assign read1_mask = index_t'((32'd1 << read1_cfg_q.log2n) - 32'd1);
  assign slot = read1_tag_q & read1_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read2_q <= '0;
    end else begin
      read2_q.valid <= read1_valid_q;
      read2_q.read <= read1_cfg_q.enable && slot[2:0] != 3'd7;
      read2_q.first <= slot == '0;
      read2_q.bank <= read1_bank_q;
      read2_q.frame <= read1_tag_q & ~read1_mask;
      read2_q.channel <= 13'(slot - (slot >> 3));
      read2_q.flags <= '0;
      read2_q.addr <= '0;
      read2_q.log2n <= read1_cfg_q.log2n;
    end
  end

  // Kept channel c is bin (c - 7N/16) mod N
  assign read2_mask = index_t'((32'd1 << read2_q.log2n) - 32'd1);
  assign bin = (index_t'(read2_q.channel) - (index_t'(7) << (read2_q.log2n - log2n_t'(4)))) & read2_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read3_q <= '0;
    end else begin
      read3_q <= read2_q;
      read3_q.addr <= addr_t'(read2_q.frame | bin);
      read3_q.flags <= frame_flags_q[record(read2_q.bank, addr_t'(read2_q.frame))];
    end
  end

  // Two banks, one written and one read in every epoch
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic write_here;
    logic read_here;

    assign write_here = write3_q.valid && write3_q.bank == 1'(bank);
    assign read_here = read3_q.valid && read3_q.read && read3_q.bank == 1'(bank);
    assign ram_req[bank] = init_done && (write_here || read_here);
    assign ram_we[bank] = write_here;
    assign ram_addr[bank] = write_here ? write3_q.addr : read3_q.addr;

    ebc_ram_1p #(
        .DataWidth($bits(cplx18_t)),
        .Depth    (Nmax),
        .Group    (RamReorder)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(ram_init_done[bank]),
        .req_i      (ram_req[bank]),
        .we_i       (ram_we[bank]),
        .addr_i     (ram_addr[bank]),
        .wdata_i    (write3_q.data),
        .rvalid_o   (ram_rvalid_unused[bank]),
        .rdata_o    (ram_rdata[bank]),
        .err_o      (ram_err[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read4_q <= '0;
      read5_q <= '0;
    end else begin
      read4_q <= read3_q;
      read5_q <= read4_q;
    end
  end

  assign unused_read = ^{read5_q.addr, read5_q.log2n};

  // A double-bit error marks the rest of the frame
  assign read_ded = read5_q.read && ram_err[read5_q.bank].ded;
  assign ecc_cur = (read5_q.first ? 1'b0 : ecc_acc_q) || read_ded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_acc_q <= 1'b0;
      out_valid_o <= 1'b0;
      overflow_o <= 1'b0;
      out_frame_q <= '0;
      out_channel_q <= '0;
      out_flags_q <= '0;
    end else begin
      out_valid_o <= read5_q.valid && read5_q.read;
      overflow_o  <= read5_q.valid && read5_q.read && read5_q.first && read5_q.flags.overflow;
      if (read5_q.valid) begin
        ecc_acc_q <= ecc_cur;
      end
      if (read5_q.valid && read5_q.read) begin
        out_frame_q <= read5_q.frame;
        out_channel_q <= read5_q.channel;
        out_flags_q <= read5_q.flags;
        out_flags_q.ecc <= read5_q.flags.ecc || ecc_cur;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read5_q.valid && read5_q.read) begin
      out_data_q <= ram_rdata[read5_q.bank];
    end
  end

  assign out_o = '{
          frame_index: out_frame_q,
          channel: out_channel_q,
          flags: out_flags_q,
          data: out_data_q
      };

  // Track the input order for the checks below. A relock moves the count
  // while every stream is stopped, so one jump between stopped samples is
  // allowed after the time base loses its lock, until the stream runs again.
  // The lock that follows reset allows none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      last_tag_q <= '0;
      locked_q <= 1'b0;
      jump_allowed_q <= 1'b0;
    end else begin
      locked_q <= locked_i;
      if (locked_q && !locked_i) begin
        jump_allowed_q <= 1'b1;
      end else if (valid_i && (enable_i || tag_jump)) begin
        jump_allowed_q <= 1'b0;
      end
      if (valid_i) begin
        seen_q <= 1'b1;
        last_tag_q <= tag_i;
      end
    end
  end

  assign tag_jump = seen_q && tag_i != last_tag_q + 1'b1;

  // Report RAM errors with the bank in the upper address bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      for (int bank = 1; bank >= 0; bank--) begin
        if (ram_err[bank].sec || ram_err[bank].ded) begin
          err_o.sec  <= ram_err[bank].sec;
          err_o.ded  <= ram_err[bank].ded;
          err_o.addr <= 20'(ram_err[bank].addr) | (20'(bank) << MaxLog2N);
        end
      end
    end
  end

  `EBC_ASSERT_INIT(max_log2n_range_a, MaxLog2N >= Log2NMin && MaxLog2N <= Log2NLimit)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      bank_clash_a,
      write3_q.valid && read3_q.valid && read3_q.read && write3_q.bank == read3_q.bank, clk_i,
      rst_ni)
  `EBC_ASSERT(tag_step_a, !(valid_i && tag_jump) || (jump_allowed_q && !enable_i), clk_i, rst_ni)

endmodule
