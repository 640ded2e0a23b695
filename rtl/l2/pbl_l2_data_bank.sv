// =============================================================================
// pbl_l2_data_bank.sv
// One sector data bank with its command queue
// =============================================================================

module pbl_l2_data_bank
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int BANK       = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Commands from T4
    input  logic                       i_cmd_valid,
    input  bank_cmd_t                  i_cmd,
    output logic                       o_afull,
    // Memory fill beats
    input  logic                       i_fill_valid,
    input  fill_beat_t                 i_fill,
    output logic                       o_fill_space,
    // Fill completions
    output logic                       o_fdone_valid,
    output fill_done_t                 o_fdone,
    input  logic                       i_fdone_pop,
    // Results
    output logic                       o_rb_valid,
    output xrsp_hdr_t                  o_rb_hdr,
    input  logic                       i_rb_pop,
    output logic        [SECTOR_W-1:0] o_rb_data,
    // Eviction data
    output logic                       o_evict_valid,
    output evict_beat_t                o_evict,
    // Status
    output logic                       o_cmd_issue,
    output ecc_evt_t                   o_ecc
);

  localparam int ROWS = SLICE_SETS * L2_WAYS;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int LAST_C = AMO_WRITE_C;
  localparam int RESV_W = AMO_WRITE_C - 1;
  localparam int RB_CNT_W = $clog2(RSPBUF_DEPTH + 1);
  localparam int FD_CNT_W = $clog2(FDONE_DEPTH + 1);
  localparam int FS_CNT_W = $clog2(FILL_STAGE_DEPTH + 1);
  localparam logic [BANK_QPTR_W:0] FILL_ROOM = 6;
  localparam logic [BANK_QPTR_W:0] FILL_URGENT = 7;
  localparam logic [WORDS_PER_SEC-1:0] ALL_WORDS = '1;

  // Fill buffer rows follow the queue rows in the payload RAM
  function automatic logic [PAY_ADDR_W-1:0] fill_row(input logic [FILL_PTR_W-1:0] slot);
    return PAY_ADDR_W'(BANK_QDEPTH) + PAY_ADDR_W'(slot);
  endfunction

  // ===========================================================================
  // Command queue
  // ===========================================================================
  bank_entry_t                   q_entry_r  [BANK_QDEPTH];
  logic        [BANK_QPTR_W-1:0] q_wr_r;
  logic        [BANK_QPTR_W-1:0] q_rd_r;
  logic        [  BANK_QPTR_W:0] q_count_r;
  logic        [  BANK_QPTR_W:0] q_free;
  bank_entry_t                   cmd_entry;
  bank_entry_t                   fill_entry;
  logic                          t4_push;
  logic                          t4_payload;
  logic                          fill_push;
  logic                          issue;

  assign q_free     = (BANK_QPTR_W + 1)'(BANK_QDEPTH) - q_count_r;
  assign t4_push    = i_cmd_valid;
  assign t4_payload = t4_push && ((cmd_entry.kind == DOP_WRITE) || (cmd_entry.kind == DOP_ATOMIC));

  always_comb begin
    cmd_entry              = '0;
    cmd_entry.row          = i_cmd.row;
    cmd_entry.line         = i_cmd.line;
    cmd_entry.sector_valid = i_cmd.sector_valid;
    cmd_entry.dirty_valid  = i_cmd.dirty_valid;
    cmd_entry.byte_mask    = i_cmd.byte_mask;
    cmd_entry.amo_op       = i_cmd.amo_op;
    cmd_entry.amo_64       = i_cmd.amo_64;
    cmd_entry.wbb_idx      = i_cmd.wbb_idx;
    cmd_entry.rsp          = i_cmd.rsp;
    case (i_cmd.op)
      BANK_READ:  cmd_entry.kind = DOP_READ;
      BANK_WRITE: cmd_entry.kind = DOP_WRITE;
      BANK_EVICT: cmd_entry.kind = DOP_EVICT;
      default:    cmd_entry.kind = DOP_ATOMIC;
    endcase
    fill_entry      = '0;
    fill_entry.kind = DOP_FILL;
  end

  always_ff @(posedge i_clk) begin
    if (t4_push) q_entry_r[q_wr_r] <= cmd_entry;
    if (fill_push) q_entry_r[q_wr_r+BANK_QPTR_W'(t4_push)] <= fill_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_r    <= '0;
      q_rd_r    <= '0;
      q_count_r <= '0;
    end else begin
      q_wr_r <= q_wr_r + BANK_QPTR_W'(t4_push) + BANK_QPTR_W'(fill_push);
      q_rd_r <= q_rd_r + BANK_QPTR_W'(issue);
      q_count_r <= q_count_r + (BANK_QPTR_W + 1)'(t4_push) + (BANK_QPTR_W + 1)'(fill_push)
                 - (BANK_QPTR_W + 1)'(issue);
    end
  end

  // ===========================================================================
  // Fill buffer
  // ===========================================================================
  fill_hdr_t                  fb_hdr_r     [FILL_DEPTH];
  logic      [FILL_PTR_W-1:0] fb_wr_r;
  logic      [FILL_PTR_W-1:0] fb_rd_r;
  logic      [  FILL_PTR_W:0] fb_count_r;
  logic      [  FILL_PTR_W:0] fb_pend_r;
  logic                       fill_written;
  logic                       fill_issue;

  // A fill enters the queue only while the T4 reserve stays free after it
  assign fill_push = (fb_pend_r != '0) && (q_free >= FILL_ROOM + (BANK_QPTR_W + 1)'(t4_push));

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fb_hdr_r[fb_wr_r] <= '{
          mshr: i_fill.mshr,
          err: i_fill.err,
          row: i_fill.row,
          line: i_fill.line,
          dirty: i_fill.dirty
      };
    end
  end

  // Only sectors already in the payload RAM count as pending
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_wr_r    <= '0;
      fb_rd_r    <= '0;
      fb_count_r <= '0;
      fb_pend_r  <= '0;
    end else begin
      fb_wr_r    <= fb_wr_r + FILL_PTR_W'(i_fill_valid);
      fb_rd_r    <= fb_rd_r + FILL_PTR_W'(fill_issue);
      fb_count_r <= fb_count_r + (FILL_PTR_W + 1)'(i_fill_valid) - (FILL_PTR_W + 1)'(fill_issue);
      fb_pend_r  <= fb_pend_r + (FILL_PTR_W + 1)'(fill_written) - (FILL_PTR_W + 1)'(fill_push);
    end
  end

  // ===========================================================================
  // Payload RAM write port
  // ===========================================================================
  // T4 write data always takes the port. A fill sector that meets it waits in
  // a two-entry stage, and staged sectors are written in arrival order.
  fill_stage_t                  stage_in;
  fill_stage_t                  stage_head;
  logic                         stage_push;
  logic                         stage_pop;
  logic                         stage_empty;
  logic        [  FS_CNT_W-1:0] stage_count;
  logic                         stage_blocked_r;
  logic                         pay_wen;
  logic        [PAY_ADDR_W-1:0] pay_waddr;
  logic        [  SECTOR_W-1:0] pay_wdata;

  assign stage_in     = '{slot: fb_wr_r, data: i_fill.data};
  assign stage_push   = i_fill_valid && (t4_payload || !stage_empty);
  assign stage_pop    = !t4_payload && !stage_empty;
  assign fill_written = !t4_payload && (i_fill_valid || !stage_empty);

  pbl_fifo #(
      .WIDTH($bits(fill_stage_t)),
      .DEPTH(FILL_STAGE_DEPTH),
      .CNT_W(FS_CNT_W)
  ) u_fill_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stage_push),
      .i_data (stage_in),
      .i_pop  (stage_pop),
      .o_data (stage_head),
      .o_empty(stage_empty),
      .o_full (),
      .o_count(stage_count)
  );

  always_comb begin
    pay_wen = t4_payload || fill_written;
    if (t4_payload) begin
      pay_waddr = PAY_ADDR_W'(q_wr_r);
      pay_wdata = i_cmd.wdata;
    end else if (!stage_empty) begin
      pay_waddr = fill_row(stage_head.slot);
      pay_wdata = stage_head.data;
    end else begin
      pay_waddr = fill_row(fb_wr_r);
      pay_wdata = i_fill.data;
    end
  end

  // A staged fill that T4 data keeps off the port holds T0 off, so that the
  // stage drains within the commands already past T0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_blocked_r <= 1'b0;
    end else begin
      stage_blocked_r <= t4_payload && !stage_empty;
    end
  end

  // The stage must have room for this sector and the one arriving now, in
  // case both meet T4 data.
  assign o_fill_space = ((FILL_PTR_W + 1)'(FILL_DEPTH) - fb_count_r >= (FILL_PTR_W + 1)'(2))
                     && ((stage_count + FS_CNT_W'(i_fill_valid)) < FS_CNT_W'(FILL_STAGE_DEPTH));

  // Fills waiting on a loaded queue hold T0 off so they cannot starve
  assign o_afull = (q_free <= (BANK_QPTR_W + 1)'(BANK_AFULL))
                || ((fb_pend_r != '0) && (q_free < FILL_URGENT))
                || stage_blocked_r;

  // ===========================================================================
  // Issue stage
  // ===========================================================================
  bank_stage_t                st_r        [1:LAST_C];
  bank_stage_t                head;
  bank_entry_t                head_entry;
  fill_hdr_t                  head_fill;
  logic                       head_valid;
  logic        [  LAST_C-1:1] lock_hit;
  logic                       same_word_2;
  logic                       same_word_4;
  logic                       fwd_ok;
  logic                       hazard;
  logic        [  RESV_W-1:0] resv_r;
  logic                       port_busy;
  logic        [RB_CNT_W-1:0] rb_count;
  logic        [FD_CNT_W-1:0] fd_count;
  logic        [RB_CNT_W-1:0] rb_inflight;
  logic        [FD_CNT_W-1:0] fd_inflight;
  logic                       rb_block;
  logic                       fd_block;

  assign head_entry = q_entry_r[q_rd_r];
  assign head_fill  = fb_hdr_r[fb_rd_r];
  assign head_valid = q_count_r != '0;

  always_comb begin
    head             = '0;
    head.valid       = 1'b1;
    head.kind        = head_entry.kind;
    head.row         = head_entry.row;
    head.line        = head_entry.line;
    head.dirty_valid = head_entry.dirty_valid;
    head.byte_mask   = head_entry.byte_mask;
    head.amo_op      = head_entry.amo_op;
    head.amo_64      = head_entry.amo_64;
    head.wbb_idx     = head_entry.wbb_idx;
    head.rsp_hdr     = head_entry.rsp;
    head.amo_word    = first_word(head_entry.byte_mask);
    case (head_entry.kind)
      DOP_READ: begin
        head.touch   = ALL_WORDS;
        head.sram_rd = 1'b1;
        head.rsp     = 1'b1;
      end
      DOP_EVICT: begin
        head.touch   = ALL_WORDS;
        head.sram_rd = 1'b1;
      end
      DOP_WRITE: begin
        head.rsp = 1'b1;
        if ((&head_entry.byte_mask) || !head_entry.sector_valid) begin
          head.touch  = ALL_WORDS;
          head.direct = 1'b1;
        end else begin
          head.lock    = head_entry.dirty_valid ? words_of(head_entry.byte_mask) : ALL_WORDS;
          head.touch   = head.lock;
          head.rmw     = 1'b1;
          head.sram_rd = 1'b1;
        end
      end
      DOP_ATOMIC: begin
        head.rsp     = 1'b1;
        head.lock    = head_entry.dirty_valid ? (WORDS_PER_SEC'(1) << head.amo_word) : ALL_WORDS;
        head.touch   = head.lock;
        head.rmw     = 1'b1;
        head.sram_rd = head_entry.sector_valid;
        head.int_amo = head_entry.amo_op < AMO_FADD32;
        if (!head_entry.sector_valid) begin
          head.zero_old = 1'b1;
          head.lock     = ALL_WORDS;
          head.touch    = ALL_WORDS;
        end
      end
      default: begin
        head.fill        = 1'b1;
        head.row         = head_fill.row;
        head.line        = head_fill.line;
        head.mshr        = head_fill.mshr;
        head.fill_err    = head_fill.err;
        head.dirty_valid = head_fill.dirty;
        if (!head_fill.err && head_fill.dirty) begin
          head.touch   = ALL_WORDS;
          head.lock    = ALL_WORDS;
          head.rmw     = 1'b1;
          head.sram_rd = 1'b1;
        end else if (!head_fill.err) begin
          head.touch  = ALL_WORDS;
          head.direct = 1'b1;
        end
      end
    endcase
  end

  // Same-word hazards against read-modify-writes still in flight
  always_comb begin
    for (int stage = 1; stage < LAST_C; stage++) begin
      lock_hit[stage] = st_r[stage].valid && st_r[stage].rmw && (st_r[stage].row == head.row)
                     && ((st_r[stage].lock & head.touch) != '0);
    end
    same_word_2 = st_r[2].int_amo && (st_r[2].amo_word == head.amo_word);
    same_word_4 = st_r[4].int_amo && (st_r[4].amo_word == head.amo_word);
  end

  // An integer atomic two stages behind another on its word takes the older
  // result from the ALU instead of the array.
  assign fwd_ok = head.int_amo && !head.zero_old && lock_hit[2] && same_word_2 && !lock_hit[1] && !lock_hit[3]
               && !lock_hit[5] && (!lock_hit[4] || same_word_4);
  assign hazard = (lock_hit != '0) && !fwd_ok;

  assign port_busy = resv_r[0] && (head.sram_rd || head.direct);

  always_comb begin
    rb_inflight = '0;
    fd_inflight = '0;
    for (int stage = 1; stage <= 3; stage++) begin
      rb_inflight = rb_inflight + RB_CNT_W'(st_r[stage].valid && st_r[stage].rsp);
      fd_inflight = fd_inflight + FD_CNT_W'(st_r[stage].valid && st_r[stage].fill);
    end
  end

  assign rb_block   = head.rsp && ((rb_count + rb_inflight) >= RB_CNT_W'(RSPBUF_DEPTH));
  assign fd_block   = head.fill && ((fd_count + fd_inflight) >= FD_CNT_W'(FDONE_DEPTH));
  assign issue      = head_valid && !hazard && !port_busy && !rb_block && !fd_block;
  assign fill_issue = issue && (head_entry.kind == DOP_FILL);

  // The slice counts queued commands from this flop, one cycle after issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmd_issue <= 1'b0;
    end else begin
      o_cmd_issue <= issue && (head_entry.kind != DOP_FILL);
    end
  end

  // The head's row is read in every cycle, so issue stays off the RAM enable.
  // Stage 1 takes the data only when the head issued.
  logic [PAY_ADDR_W-1:0] pay_raddr;
  logic [  SECTOR_W-1:0] pay1;

  assign pay_raddr = (head_entry.kind == DOP_FILL) ? fill_row(fb_rd_r) : PAY_ADDR_W'(q_rd_r);

  pbl_sram_2p #(
      .DEPTH(PAY_DEPTH),
      .WIDTH(SECTOR_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_ren  (head_valid),
      .i_raddr(pay_raddr),
      .o_rdata(pay1),
      .i_wen  (pay_wen),
      .i_waddr(pay_waddr),
      .i_wdata(pay_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else begin
      resv_r <= {issue && head.rmw, resv_r[RESV_W-1:1]};
    end
  end

  // ===========================================================================
  // Pipeline stages
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LAST_C; stage++) st_r[stage] <= '0;
    end else begin
      st_r[1]     <= issue ? head : '0;
      st_r[1].fwd <= issue && fwd_ok;
      for (int stage = 2; stage <= LAST_C; stage++) st_r[stage] <= st_r[stage-1];
    end
  end

  // ===========================================================================
  // Data array and check bits
  // ===========================================================================
  logic [     SECTOR_W-1:0] pay2_r;
  logic [     SECTOR_W-1:0] pay3_r;
  logic                     sram_en;
  logic [WORDS_PER_SEC-1:0] sram_we;
  logic [   ROW_ADDR_W-1:0] sram_addr;
  logic [     SECTOR_W-1:0] wr_data;
  logic [ SECTOR_BYTES-1:0] wr_mask;
  logic [        ROW_W-1:0] sram_wdata;
  logic [        ROW_W-1:0] sram_rdata;
  logic [     SECTOR_W-1:0] row6_data;
  logic [     SECTOR_W-1:0] mdata_r    [4:LAST_C];
  logic [ SECTOR_BYTES-1:0] mmask_r    [4:LAST_C];
  logic [WORDS_PER_SEC-1:0] gran_r     [4:LAST_C];
  logic [MASK_PER_WORD-1:0] newmask_r  [4:LAST_C];
  logic                     poison_r   [4:LAST_C];
  logic [       WORD_W-1:0] amo_result;

  always_comb begin
    row6_data = mdata_r[LAST_C];
    row6_data[st_r[LAST_C].amo_word*WORD_W+:WORD_W] =
        (st_r[LAST_C].kind == DOP_ATOMIC) ? amo_result
                                          : mdata_r[LAST_C][st_r[LAST_C].amo_word*WORD_W+:WORD_W];
  end

  // Late writes at stage 6 own the port, and issue keeps stage 1 off that cycle
  always_comb begin
    sram_en   = 1'b0;
    sram_we   = '0;
    sram_addr = st_r[1].row[ROW_ADDR_W-1:0];
    wr_data   = pay1;
    wr_mask   = '0;
    if (st_r[1].kind == DOP_WRITE) begin
      wr_mask = st_r[1].byte_mask;
      for (int byte_idx = 0; byte_idx < SECTOR_BYTES; byte_idx++) begin
        if (!st_r[1].byte_mask[byte_idx]) wr_data[byte_idx*8+:8] = '0;
      end
    end
    if (st_r[LAST_C].valid && st_r[LAST_C].rmw) begin
      sram_en   = gran_r[LAST_C] != '0;
      sram_we   = gran_r[LAST_C];
      sram_addr = st_r[LAST_C].row[ROW_ADDR_W-1:0];
      wr_data   = row6_data;
      wr_mask   = mmask_r[LAST_C];
    end else if (st_r[1].valid && (st_r[1].sram_rd || st_r[1].direct)) begin
      sram_en = 1'b1;
      sram_we = st_r[1].direct ? '1 : '0;
    end
  end

  for (genvar word = 0; word < WORDS_PER_SEC; word++) begin : g_enc
    logic [WORD_CHK_W-1:0] check;

    pbl_secded_enc #(
        .DATA_W(WORD_ECC_IN_W),
        .CHK_W (WORD_CHK_W)
    ) u_enc (
        .i_data ({wr_mask[word*MASK_PER_WORD+:MASK_PER_WORD], wr_data[word*WORD_W+:WORD_W]}),
        .o_check(check)
    );

    assign sram_wdata[word*GRANULE_W+:GRANULE_W] = {
      check, wr_mask[word*MASK_PER_WORD+:MASK_PER_WORD], wr_data[word*WORD_W+:WORD_W]
    };
  end

  pbl_sram_sp #(
      .DEPTH  (ROWS),
      .WIDTH  (ROW_W),
      .GRANULE(GRANULE_W)
  ) u_array (
      .i_clk  (i_clk),
      .i_en   (sram_en),
      .i_we   (sram_we),
      .i_addr (sram_addr),
      .i_wdata(sram_wdata),
      .o_rdata(sram_rdata)
  );

  always_ff @(posedge i_clk) begin
    pay2_r <= pay1;
    pay3_r <= pay2_r;
  end

  // ===========================================================================
  // Stage 2: check and correct
  // ===========================================================================
  logic [     SECTOR_W-1:0] dec_data_r;
  logic [ SECTOR_BYTES-1:0] dec_mask_r;
  logic [WORDS_PER_SEC-1:0] dec_corr_r;
  logic [WORDS_PER_SEC-1:0] dec_uncorr_r;
  logic [   WORD_CHK_W-1:0] dec_syn_r        [WORDS_PER_SEC];
  logic [WORD_ECC_IN_W-1:0] word_fixed       [WORDS_PER_SEC];
  logic [WORDS_PER_SEC-1:0] word_uncorr;
  logic [       WORD_W-1:0] amo_dec_word_r;
  logic [MASK_PER_WORD-1:0] amo_dec_mask_r;
  logic                     amo_dec_uncorr_r;
  logic                     amo_upper_r;

  for (genvar word = 0; word < WORDS_PER_SEC; word++) begin : g_dec
    logic [GRANULE_W-1:0] granule;
    logic [WORD_ECC_IN_W-1:0] fixed;
    logic [WORD_CHK_W-1:0] syndrome;
    logic corrected;
    logic uncorrectable;

    assign granule = sram_rdata[word*GRANULE_W+:GRANULE_W];

    pbl_secded_dec #(
        .DATA_W(WORD_ECC_IN_W),
        .CHK_W (WORD_CHK_W)
    ) u_dec (
        .i_data         (granule[WORD_ECC_IN_W-1:0]),
        .i_check        (granule[GRANULE_W-1:WORD_ECC_IN_W]),
        .o_data         (fixed),
        .o_syndrome     (syndrome),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable)
    );

    always_ff @(posedge i_clk) begin
      dec_data_r[word*WORD_W+:WORD_W]               <= fixed[WORD_W-1:0];
      dec_mask_r[word*MASK_PER_WORD+:MASK_PER_WORD] <= fixed[WORD_ECC_IN_W-1:WORD_W];
      dec_corr_r[word]                              <= corrected;
      dec_uncorr_r[word]                            <= uncorrectable;
      dec_syn_r[word]                               <= syndrome;
    end

    assign word_fixed[word]  = fixed;
    assign word_uncorr[word] = uncorrectable;
  end

  // The atomic's word is picked here to keep the mux off the ALU stage
  always_ff @(posedge i_clk) begin
    amo_dec_word_r <= st_r[2].zero_old ? '0 : word_fixed[st_r[2].amo_word][WORD_W-1:0];
    amo_dec_mask_r <= st_r[2].zero_old ? '0 : word_fixed[st_r[2].amo_word][WORD_ECC_IN_W-1:WORD_W];
    amo_dec_uncorr_r <= !st_r[2].zero_old && word_uncorr[st_r[2].amo_word];
    amo_upper_r <= st_r[2].byte_mask[st_r[2].amo_word*MASK_PER_WORD+MASK_PER_WORD/2];
  end

  // ===========================================================================
  // Stage 3: results, merge and atomic operands
  // ===========================================================================
  // The stage 3 view reads only the fields its step needs
  /* verilator lint_off UNUSEDSIGNAL */
  bank_stage_t                     s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   WORD_IDX_W-1:0] word3;
  logic        [WORDS_PER_SEC-1:0] word3_onehot;
  logic        [       WORD_W-1:0] old_word;
  logic        [MASK_PER_WORD-1:0] old_word_mask;
  logic        [MASK_PER_WORD-1:0] amo_bytes;
  logic        [MASK_PER_WORD-1:0] amo_new_mask;
  logic                            amo_upper;
  logic        [     WORD_W/2-1:0] amo_fp_old;
  logic                            amo_poison;
  logic        [       WORD_W-1:0] amo_fwd;
  logic        [       WORD_W-1:0] old_return;
  logic        [     SECTOR_W-1:0] merge_data;
  logic        [ SECTOR_BYTES-1:0] merge_mask;
  logic        [WORDS_PER_SEC-1:0] covered;
  logic        [WORDS_PER_SEC-1:0] bad_words;
  logic        [WORDS_PER_SEC-1:0] gran3;
  logic        [WORDS_PER_SEC-1:0] check_words;
  logic                            data_err;
  xrsp_hdr_t                       rsp_hdr;
  logic        [     SECTOR_W-1:0] rsp_data;

  logic        [     SECTOR_W-1:0] old_data;
  logic        [ SECTOR_BYTES-1:0] old_mask;
  logic        [WORDS_PER_SEC-1:0] old_uncorr;

  assign s3 = st_r[3];

  // A write to a sector that held nothing starts from zeros, not the array
  assign old_data = s3.zero_old ? '0 : dec_data_r;
  assign old_mask = s3.zero_old ? '0 : dec_mask_r;
  assign old_uncorr = s3.zero_old ? '0 : dec_uncorr_r;
  assign word3 = s3.amo_word;
  assign word3_onehot = WORDS_PER_SEC'(1) << word3;
  assign amo_bytes = s3.byte_mask[word3*MASK_PER_WORD+:MASK_PER_WORD];
  assign amo_upper = amo_upper_r;
  assign amo_fp_old = amo_upper ? amo_dec_word_r[WORD_W-1:WORD_W/2] : amo_dec_word_r[WORD_W/2-1:0];
  assign old_word = s3.fwd ? amo_fwd : amo_dec_word_r;
  assign old_word_mask = s3.fwd ? newmask_r[5] : (s3.dirty_valid ? amo_dec_mask_r : '0);
  assign amo_new_mask = old_word_mask | amo_bytes;
  assign amo_poison = s3.fwd ? poison_r[5] : amo_dec_uncorr_r;
  assign old_return    = s3.amo_64 ? old_word
                       : {32'b0, amo_upper ? old_word[WORD_W-1:32] : old_word[31:0]};

  always_comb begin
    merge_data = old_data;
    merge_mask = s3.dirty_valid ? old_mask : '0;
    covered    = '0;
    case (s3.kind)
      DOP_WRITE: begin
        for (int byte_idx = 0; byte_idx < SECTOR_BYTES; byte_idx++) begin
          if (s3.byte_mask[byte_idx]) merge_data[byte_idx*8+:8] = pay3_r[byte_idx*8+:8];
        end
        merge_mask = merge_mask | s3.byte_mask;
        for (int word = 0; word < WORDS_PER_SEC; word++) begin
          covered[word] = &s3.byte_mask[word*MASK_PER_WORD+:MASK_PER_WORD];
        end
      end
      DOP_FILL: begin
        for (int byte_idx = 0; byte_idx < SECTOR_BYTES; byte_idx++) begin
          if (!dec_mask_r[byte_idx]) merge_data[byte_idx*8+:8] = pay3_r[byte_idx*8+:8];
        end
        merge_mask = dec_mask_r;
      end
      DOP_ATOMIC: begin
        merge_mask[word3*MASK_PER_WORD+:MASK_PER_WORD] = amo_new_mask;
        covered = s3.fwd ? word3_onehot : '0;
      end
      default: ;
    endcase
  end

  // Words that fail the check and are not wholly overwritten keep their bad
  // check bits, so the error is seen again instead of being re-encoded away.
  assign bad_words   = old_uncorr & ~covered;
  assign gran3       = ((s3.kind == DOP_ATOMIC) && amo_poison) ? '0 : (s3.lock & ~bad_words);
  assign check_words = s3.sram_rd ? (s3.touch & ~(s3.fwd ? word3_onehot : '0)) : '0;

  always_comb begin
    case (s3.kind)
      DOP_READ:   data_err = dec_uncorr_r != '0;
      DOP_WRITE:  data_err = s3.rmw && ((bad_words & s3.lock) != '0);
      DOP_ATOMIC: data_err = amo_poison;
      default:    data_err = 1'b0;
    endcase
  end

  always_comb begin
    rsp_hdr = s3.rsp_hdr;
    if (data_err) rsp_hdr.err = ERR_DATA;
    rsp_data = '0;
    if (s3.kind == DOP_READ) rsp_data = dec_data_r;
    if (s3.kind == DOP_ATOMIC) rsp_data[WORD_W-1:0] = old_return;
  end

  always_ff @(posedge i_clk) begin
    mdata_r[4]   <= merge_data;
    mmask_r[4]   <= merge_mask;
    gran_r[4]    <= gran3;
    newmask_r[4] <= amo_new_mask;
    poison_r[4]  <= amo_poison;
    for (int stage = 5; stage <= LAST_C; stage++) begin
      mdata_r[stage]   <= mdata_r[stage-1];
      mmask_r[stage]   <= mmask_r[stage-1];
      gran_r[stage]    <= gran_r[stage-1];
      newmask_r[stage] <= newmask_r[stage-1];
      poison_r[stage]  <= poison_r[stage-1];
    end
  end

  // ===========================================================================
  // Atomic unit, operands at stage 3 and result at stage 6
  // ===========================================================================
  logic amo_valid_out;

  pbl_l2_atomic u_atomic (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (s3.valid && (s3.kind == DOP_ATOMIC)),
      .i_op     (s3.amo_op),
      .i_amo_64 (s3.amo_64),
      .i_upper  (amo_upper),
      .i_old    (old_word),
      .i_fp_old (amo_fp_old),
      .i_operand(pay3_r[WORD_W-1:0]),
      .i_compare(pay3_r[2*WORD_W-1:WORD_W]),
      .o_fwd    (amo_fwd),
      .o_valid  (amo_valid_out),
      .o_result (amo_result)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic       fd_full;
  logic       fd_empty;
  fill_done_t fdone_in;

  pbl_l2_data_rbuf #(
      .HDR_W (XRSP_HDR_W),
      .DATA_W(SECTOR_W),
      .DEPTH (RSPBUF_DEPTH),
      .CNT_W (RB_CNT_W)
  ) u_rspbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s3.valid && s3.rsp),
      .i_hdr  (rsp_hdr),
      .i_data (rsp_data),
      .o_count(rb_count),
      .o_valid(o_rb_valid),
      .o_hdr  (o_rb_hdr),
      .i_pop  (i_rb_pop),
      .o_data (o_rb_data)
  );

  assign fdone_in = '{mshr: s3.mshr, sector: SECTOR_IDX_W'(BANK), err: s3.fill_err};

  pbl_fifo #(
      .WIDTH($bits(fill_done_t)),
      .DEPTH(FDONE_DEPTH),
      .CNT_W(FD_CNT_W)
  ) u_fdone (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s3.valid && s3.fill),
      .i_data (fdone_in),
      .i_pop  (i_fdone_pop),
      .o_data (o_fdone),
      .o_empty(fd_empty),
      .o_full (fd_full),
      .o_count(fd_count)
  );

  assign o_fdone_valid = !fd_empty;

  assign o_evict_valid = s3.valid && (s3.kind == DOP_EVICT);
  assign o_evict.idx   = s3.wbb_idx;
  assign o_evict.mask  = s3.dirty_valid ? dec_mask_r : '0;
  assign o_evict.data  = dec_data_r;

  // Data error report, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corr <= s3.valid && ((dec_corr_r & check_words) != '0);
      o_ecc.uncorr <= s3.valid && ((dec_uncorr_r & check_words) != '0);
      o_ecc.line <= s3.line;
      o_ecc.sector <= SECTOR_IDX_W'(BANK);
      o_ecc.word <= '0;
      o_ecc.syndrome <= dec_syn_r[0];
      for (int word = WORDS_PER_SEC - 1; word >= 0; word--) begin
        if (check_words[word] && (dec_corr_r[word] || dec_uncorr_r[word])) begin
          o_ecc.word     <= WORD_IDX_W'(word);
          o_ecc.syndrome <= dec_syn_r[word];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((BANK_QPTR_W + 1)'(t4_push) + (BANK_QPTR_W + 1)'(fill_push)) <= q_free);
  a_fill_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (i_fill.sector == SECTOR_IDX_W'(BANK)));
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (fb_count_r < (FILL_PTR_W + 1)'(FILL_DEPTH)));
  a_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (st_r[LAST_C].valid && st_r[LAST_C].rmw) |->
      !(st_r[1].valid && (st_r[1].sram_rd || st_r[1].direct)));
  a_atomic_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid && (i_cmd.op == BANK_ATOMIC)) |->
      ($countones(
      i_cmd.byte_mask
  ) == (i_cmd.amo_64 ? 8 : 4)));
  a_fdone_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s3.valid && s3.fill) |-> !fd_full);
  a_amo_upper_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3.valid && (s3.kind == DOP_ATOMIC)) |-> (amo_upper_r == amo_bytes[MASK_PER_WORD/2]));
  a_fp_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3.valid && s3.fwd) |-> (s3.amo_op < AMO_FADD32));
  a_amo_result_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (st_r[LAST_C].valid && (st_r[LAST_C].kind == DOP_ATOMIC)) |-> amo_valid_out);

  // Payload RAM
  logic        [FILL_DEPTH-1:0] fill_in_ram_q;
  int unsigned                  stage_wait_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_in_ram_q <= '0;
      stage_wait_q  <= 0;
    end else begin
      if (fill_issue) fill_in_ram_q[fb_rd_r] <= 1'b0;
      if (fill_written) fill_in_ram_q[pay_waddr[FILL_PTR_W-1:0]] <= 1'b1;
      stage_wait_q <= (stage_empty || stage_pop) ? 0 : stage_wait_q + 1;
    end
  end

  a_payload_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid && pay_wen) |-> (pay_raddr != pay_waddr));
  a_fill_data_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_issue |-> fill_in_ram_q[fb_rd_r]);
  a_fill_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_written |-> !fill_in_ram_q[pay_waddr[FILL_PTR_W-1:0]]);
  a_stage_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_wait_q < 16);
`endif

endmodule
