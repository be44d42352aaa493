// =============================================================================
// bdz_chan_wdata.sv : channel write buffer and write beat timing
// =============================================================================

module bdz_chan_wdata
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [4:0] i_t_wl,

    // write accepted this cycle, and its buffer slot
    input  logic                      i_alloc,
    input  logic [   SECTOR_BITS-1:0] i_data,
    input  logic [SECTOR_CHECK_W-1:0] i_check,
    output logic [   WBUF_SLOT_W-1:0] o_slot,

    // WR issued this cycle
    input logic                   i_issue,
    input logic [WBUF_SLOT_W-1:0] i_issue_slot,
    input logic [      WORDS-1:0] i_issue_mask,

    // error injection
    input logic i_inj_valid,
    input logic i_inj_double,

    // write data pins
    output logic                      o_dram_wvalid,
    output logic [        DATA_W-1:0] o_dram_wdata,
    output logic [  BEAT_CHECK_W-1:0] o_dram_wcheck,
    output logic [WORDS_PER_BEAT-1:0] o_dram_wmask,
    output logic                      o_busy
);

  localparam int RAM_DEPTH = 2 * WBUF_SLOTS;
  localparam int RAM_ADDR_W = WBUF_SLOT_W + 1;
  localparam int META_W = WBUF_SLOT_W + WORDS + 2;

  // ===========================================================================
  // Buffer fill
  // ===========================================================================

  logic [      DATA_W-1:0] hold_data_r;
  logic [BEAT_CHECK_W-1:0] hold_check_r;
  logic [  WBUF_SLOTS-1:0] free_r;
  logic [  WBUF_SLOTS-1:0] free_nxt;
  logic [  WBUF_SLOTS-1:0] free_kept;
  logic [  WBUF_SLOTS-1:0] free_taken;
  logic [ WBUF_SLOT_W-1:0] next_idx;
  logic [ WBUF_SLOT_W-1:0] head_slot;
  logic [  WBUF_SLOTS-1:0] release_r;
  logic                    second_r;
  logic                    free_found_r;
  logic [ WBUF_SLOT_W-1:0] free_idx_r;
  logic [  WBUF_SLOTS-1:0] free_onehot_r;
  logic                    fill_second_r;
  logic [ WBUF_SLOT_W-1:0] fill_slot_r;
  logic                    ram_we;
  logic [  RAM_ADDR_W-1:0] ram_waddr;
  logic [  WBUF_WIDTH-1:0] ram_wdata;

  // The next free slot is found a cycle ahead, so that the buffer address
  // and the queue entry start from flops. Both outcomes of this cycle's
  // allocation are searched from flops, and the late input only selects.
  assign free_kept  = free_r | (second_r ? release_r : '0);
  assign free_taken = free_kept & ~free_onehot_r;
  assign free_nxt   = i_alloc ? free_taken : free_kept;
  assign next_idx   = i_alloc ? lowest_slot(free_taken) : lowest_slot(free_kept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_found_r  <= 1'b1;
      free_idx_r    <= '0;
      free_onehot_r <= WBUF_SLOTS'(1);
    end else begin
      free_found_r  <= (free_nxt != '0);
      free_idx_r    <= next_idx;
      free_onehot_r <= WBUF_SLOTS'(1) << next_idx;
    end
  end

  assign o_slot = free_idx_r;

  // Beat 0 goes in at acceptance, beat 1 from the hold register a cycle later
  always_comb begin
    ram_we    = i_alloc || fill_second_r;
    ram_waddr = {free_idx_r, 1'b0};
    ram_wdata = {i_check[0+:BEAT_CHECK_W], i_data[0+:DATA_W]};
    if (fill_second_r) begin
      ram_waddr = {fill_slot_r, 1'b1};
      ram_wdata = {hold_check_r, hold_data_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      hold_data_r  <= i_data[DATA_W+:DATA_W];
      hold_check_r <= i_check[BEAT_CHECK_W+:BEAT_CHECK_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_second_r <= 1'b0;
      fill_slot_r   <= '0;
    end else begin
      fill_second_r <= i_alloc;
      if (i_alloc) begin
        fill_slot_r <= free_idx_r;
      end
    end
  end

  // ===========================================================================
  // Issued writes
  // ===========================================================================

  logic [META_W-1:0] push_meta;
  logic [META_W-1:0] head_meta;
  logic              fifo_full;
  logic              fifo_empty;
  logic [       4:0] fifo_count;
  logic              fifo_pop;
  logic [ WORDS-1:0] head_mask;
  logic [ WORDS-1:0] head_flip;
  logic              head_inject;
  logic              head_double;
  logic              inj_pending_r;
  logic              inj_double_r;
  logic [WL_MAX-1:0] due_r;
  logic [WL_MAX-1:0] due_set;

  // Injection is armed for the next WR issued after the request
  assign push_meta = {i_issue_slot, i_issue_mask, inj_pending_r, inj_double_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_pending_r <= 1'b0;
      inj_double_r  <= 1'b0;
    end else if (i_inj_valid) begin
      inj_pending_r <= 1'b1;
      inj_double_r  <= i_inj_double;
    end else begin
      inj_pending_r <= inj_pending_r && !i_issue;
    end
  end

  // Issued writes in order. The entry at the write pointer is free unless
  // the queue is full and keeps its head, so it is written every cycle and
  // the WR decision of the pick only moves the pointer.
  localparam int ISSUED_W = $clog2(WR_INFLIGHT);

  logic [  META_W-1:0] issued_r       [WR_INFLIGHT];
  logic [ISSUED_W-1:0] issued_wr_r;
  logic [ISSUED_W-1:0] issued_rd_r;
  logic [         4:0] issued_count_r;

  assign fifo_full  = issued_count_r == 5'(WR_INFLIGHT);
  assign fifo_empty = issued_count_r == '0;
  assign fifo_count = issued_count_r;
  assign head_meta  = issued_r[issued_rd_r];

  // Sums are formed ahead of the WR decision, which only selects
  logic [ISSUED_W-1:0] issued_wr_next;
  logic [         4:0] count_kept;
  logic [         4:0] count_added;

  assign issued_wr_next = issued_wr_r + ISSUED_W'(1);
  assign count_kept     = fifo_pop ? issued_count_r - 5'd1 : issued_count_r;
  assign count_added    = fifo_pop ? issued_count_r : issued_count_r + 5'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_wr_r    <= '0;
      issued_rd_r    <= '0;
      issued_count_r <= '0;
    end else begin
      issued_wr_r    <= i_issue ? issued_wr_next : issued_wr_r;
      issued_rd_r    <= issued_rd_r + ISSUED_W'(fifo_pop);
      issued_count_r <= i_issue ? count_added : count_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fifo_full || fifo_pop) issued_r[issued_wr_r] <= push_meta;
  end

  // An injection lands in the lowest word that the WR writes, since a masked
  // word never reaches the DRAM.
  assign {head_slot, head_mask, head_inject, head_double} = head_meta;
  assign head_flip = head_inject ? (~head_mask & (head_mask + WORDS'(1))) : '0;

  // The buffer is read tWL - 1 cycles after the WR is chosen, so that its
  // registered beat meets the pins exactly tWL after the command.
  always_comb begin
    due_set = '0;
    if (i_issue) begin
      due_set[(i_t_wl>=5'd2)?(i_t_wl-5'd2) : 5'd0] = 1'b1;
    end
  end

  // The slot of the head write is found while its first beat is read and
  // freed a cycle later, after its second.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r     <= '0;
      second_r  <= 1'b0;
      release_r <= '0;
    end else begin
      due_r    <= (due_r >> 1) | due_set;
      second_r <= due_r[0];
      if (due_r[0]) begin
        release_r <= WBUF_SLOTS'(1) << head_slot;
      end
    end
  end

  assign fifo_pop = second_r;

  // ===========================================================================
  // Buffer read and pins
  // ===========================================================================

  logic                      ram_re;
  logic [    RAM_ADDR_W-1:0] ram_raddr;
  logic [    WBUF_WIDTH-1:0] ram_rdata;
  logic                      beat_valid_r;
  logic [WORDS_PER_BEAT-1:0] beat_mask_r;
  logic [WORDS_PER_BEAT-1:0] beat_flip_r;
  logic                      beat_double_r;
  logic [        DATA_W-1:0] flip_bits;
  logic                      wvalid_r;
  logic [        DATA_W-1:0] wdata_r;
  logic [  BEAT_CHECK_W-1:0] wcheck_r;
  logic [WORDS_PER_BEAT-1:0] wmask_r;

  assign ram_re    = due_r[0] || second_r;
  assign ram_raddr = {head_slot, second_r};

  bdz_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WBUF_WIDTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r  <= 1'b0;
      beat_mask_r   <= '0;
      beat_flip_r   <= '0;
      beat_double_r <= 1'b0;
      wvalid_r      <= 1'b0;
      wdata_r       <= '0;
      wcheck_r      <= '0;
      wmask_r       <= '0;
    end else begin
      beat_valid_r <= ram_re;
      beat_mask_r  <= second_r ? head_mask[WORDS_PER_BEAT+:WORDS_PER_BEAT] :
          head_mask[0+:WORDS_PER_BEAT];
      beat_flip_r <= second_r ? head_flip[WORDS_PER_BEAT+:WORDS_PER_BEAT] :
          head_flip[0+:WORDS_PER_BEAT];
      beat_double_r <= head_double;

      wvalid_r <= beat_valid_r;
      if (beat_valid_r) begin
        wdata_r  <= ram_rdata[0+:DATA_W] ^ flip_bits;
        wcheck_r <= ram_rdata[DATA_W+:BEAT_CHECK_W];
        wmask_r  <= beat_mask_r;
      end
    end
  end

  // data bit 0 of the flipped word, and bit 1 for a double flip
  always_comb begin
    flip_bits = '0;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      flip_bits[WORD_W*w]   = beat_flip_r[w];
      flip_bits[WORD_W*w+1] = beat_flip_r[w] && beat_double_r;
    end
  end

  assign o_dram_wvalid = wvalid_r;
  assign o_dram_wdata = wdata_r;
  assign o_dram_wcheck = wcheck_r;
  assign o_dram_wmask = wmask_r;
  assign o_busy = !fifo_empty || beat_valid_r || wvalid_r;

  // Slot free once both beats are read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_alloc_finds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> free_found_r);

  a_slot_ahead_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_found_r |-> (free_r[free_idx_r] && (free_onehot_r == (WBUF_SLOTS'(1) << free_idx_r))));

  a_one_fill_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !fill_second_r);

  a_issued_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !fifo_full);

  a_issued_slot_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !free_r[i_issue_slot]);

  a_flip_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_flip));

  a_flip_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_flip & head_mask) == '0);

  a_beat_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r[0] |-> !fifo_empty);

  a_release_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_r |-> (release_r == (WBUF_SLOTS'(1) << head_slot)));

  a_no_second_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(due_r[0] && second_r));

  a_issued_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fifo_count) <= WR_INFLIGHT);

  a_issued_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> !fifo_empty);

  a_wl_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (i_t_wl >= 5'd2));

  a_pins_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wvalid_r && !$past(
      wvalid_r
  )) |=> wvalid_r);
`endif

endmodule
