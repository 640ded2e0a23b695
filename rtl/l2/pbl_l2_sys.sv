// =============================================================================
// pbl_l2_sys.sv
// Slice system-port engine for host-coherent lines
// =============================================================================

module pbl_l2_sys
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [   SLICE_W-1:0] i_slice_id,
    // Host-coherent reads from the MSHRs
    input  logic                        i_rd_valid,
    input  mem_rd_t                     i_rd,
    output logic                        o_rd_ready,
    // Write-throughs and atomics from T4, by MSHR
    input  logic                        i_op_valid,
    input  logic       [ L2_MSHR_W-1:0] i_op_mshr,
    input  xreq_flit_t                  i_op_flit,
    // Fill beats to the banks
    output logic                        o_fill_valid,
    output fill_beat_t                  o_fill,
    input  logic       [NUM_SECTOR-1:0] i_fill_space,
    input  logic                        i_mem_r_take,
    output logic                        o_rd_done_valid,
    output logic       [ L2_MSHR_W-1:0] o_rd_done_mshr,
    // Completions of write-throughs and atomics to the MSHRs
    output logic                        o_done_valid,
    output fill_done_t                  o_done,
    input  logic                        i_done_ready,
    // Atomic results
    output logic                        o_rsp_valid,
    output xrsp_flit_t                  o_rsp,
    input  logic                        i_rsp_ready,
    // System port, local IDs
    output logic                        o_sys_arvalid,
    output sys_ax_t                     o_sys_ar,
    input  logic                        i_sys_arready,
    output logic                        o_sys_awvalid,
    output sys_ax_t                     o_sys_aw,
    input  logic                        i_sys_awready,
    output logic                        o_sys_wvalid,
    output mem_w_t                      o_sys_w,
    input  logic                        i_sys_wready,
    input  logic                        i_sys_bvalid,
    input  sys_b_t                      i_sys_b,
    output logic                        o_sys_bready,
    input  logic                        i_sys_rvalid,
    input  sys_r_t                      i_sys_r,
    output logic                        o_sys_rready,
    // Status
    output logic       [NUM_BUCKET-1:0] o_bucket_busy,
    output logic                        o_rd_err,
    output logic                        o_wr_err,
    output logic       [      PA_W-1:0] o_err_addr
);

  localparam int SLOTS = 1 << SYS_LID_W;
  localparam int SLOT_W = SYS_LID_W;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FLIT_W = $bits(xreq_flit_t);
  localparam int FP_LAT = 3;
  localparam int FP_STAGES = FP_LAT + 1;

  localparam logic [5:0] ATOP_LOAD_ADD = 6'b100000;
  localparam logic [5:0] ATOP_LOAD_CLR = 6'b100001;
  localparam logic [5:0] ATOP_LOAD_EOR = 6'b100010;
  localparam logic [5:0] ATOP_LOAD_SET = 6'b100011;
  localparam logic [5:0] ATOP_LOAD_SMAX = 6'b100100;
  localparam logic [5:0] ATOP_LOAD_SMIN = 6'b100101;
  localparam logic [5:0] ATOP_LOAD_UMAX = 6'b100110;
  localparam logic [5:0] ATOP_LOAD_UMIN = 6'b100111;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;

  typedef enum logic [2:0] {
    SK_READ  = 3'd0,
    SK_WRITE = 3'd1,
    SK_AMO   = 3'd2,
    SK_FREAD = 3'd3,
    SK_FCMP  = 3'd4
  } slot_kind_e;

  typedef enum logic [1:0] {
    IS_READ  = 2'd0,
    IS_OP    = 2'd1,
    IS_RETRY = 2'd2
  } issue_src_e;

  function automatic logic [5:0] atop_of(input amo_op_e op);
    case (op)
      AMO_ADD:  return ATOP_LOAD_ADD;
      AMO_AND:  return ATOP_LOAD_CLR;
      AMO_XOR:  return ATOP_LOAD_EOR;
      AMO_OR:   return ATOP_LOAD_SET;
      AMO_SMAX: return ATOP_LOAD_SMAX;
      AMO_SMIN: return ATOP_LOAD_SMIN;
      AMO_UMAX: return ATOP_LOAD_UMAX;
      AMO_UMIN: return ATOP_LOAD_UMIN;
      AMO_EXCH: return ATOP_SWAP;
      default:  return ATOP_COMPARE;
    endcase
  endfunction

  function automatic logic is_fp(input amo_op_e op);
    return (op == AMO_FADD32) || (op == AMO_FADD16X2);
  endfunction

  function automatic logic [SECTOR_OFF_W-1:0] low_byte(input logic [SECTOR_BYTES-1:0] mask);
    logic [SECTOR_OFF_W-1:0] idx;
    idx = '0;
    for (int position = SECTOR_BYTES - 1; position >= 0; position--) begin
      if (mask[position]) idx = SECTOR_OFF_W'(position);
    end
    return idx;
  endfunction

  function automatic logic [SECTOR_IDX_W-1:0] low_sector(input logic [NUM_SECTOR-1:0] mask);
    logic [SECTOR_IDX_W-1:0] idx;
    idx = '0;
    for (int s = NUM_SECTOR - 1; s >= 0; s--) begin
      if (mask[s]) idx = SECTOR_IDX_W'(s);
    end
    return idx;
  endfunction

  function automatic logic [SECTOR_IDX_W-1:0] high_sector(input logic [NUM_SECTOR-1:0] mask);
    logic [SECTOR_IDX_W-1:0] idx;
    idx = '0;
    for (int s = 0; s < NUM_SECTOR; s++) begin
      if (mask[s]) idx = SECTOR_IDX_W'(s);
    end
    return idx;
  endfunction

  // ===========================================================================
  // Slot state, one slot per local ID
  // ===========================================================================
  logic       [    SLOTS-1:0]                   busy_r;
  slot_kind_e [    SLOTS-1:0]                   kind_r;
  logic       [    SLOTS-1:0][   L2_MSHR_W-1:0] mshr_r;
  logic       [    SLOTS-1:0][ LINE_ADDR_W-1:0] line_r;
  logic       [    SLOTS-1:0][    L2_ROW_W-1:0] row_r;
  logic       [    SLOTS-1:0][  NUM_SECTOR-1:0] mask_r;
  logic       [    SLOTS-1:0][  NUM_SECTOR-1:0] dirty_r;
  logic       [    SLOTS-1:0][SECTOR_IDX_W-1:0] sector_r;
  logic       [    SLOTS-1:0][SECTOR_OFF_W-1:0] offset_r;
  logic       [    SLOTS-1:0]                   wide_r;
  logic       [    SLOTS-1:0]                   half_r;
  logic       [    SLOTS-1:0][       SRC_W-1:0] dst_r;
  logic       [    SLOTS-1:0][      XTXN_W-1:0] txn_r;
  logic       [    SLOTS-1:0][            31:0] operand_r;
  logic       [    SLOTS-1:0][            31:0] expect_r;
  logic       [    SLOTS-1:0][            31:0] sum_r;
  logic       [    SLOTS-1:0][      WORD_W-1:0] old_r;
  logic       [    SLOTS-1:0]                   got_r_r;
  logic       [    SLOTS-1:0]                   got_b_r;
  logic       [    SLOTS-1:0]                   err_r;
  logic       [    SLOTS-1:0]                   finish_r;
  logic       [    SLOTS-1:0]                   fp_want_r;
  logic       [    SLOTS-1:0]                   retry_r;

  // ===========================================================================
  // Operation queue and payload RAM, by MSHR
  // ===========================================================================
  logic                                         opq_empty;
  logic                                         opq_full;
  logic                                         opq_pop;
  logic       [L2_MSHR_W-1:0]                   opq_head;
  xreq_flit_t                                   op_rdata;

  pbl_fifo #(
      .WIDTH(L2_MSHR_W),
      .DEPTH(L2_MSHRS)
  ) u_opq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_op_valid),
      .i_data (i_op_mshr),
      .i_pop  (opq_pop),
      .o_data (opq_head),
      .o_empty(opq_empty),
      .o_full (opq_full),
      .o_count()
  );

  pbl_sram_2p #(
      .DEPTH(L2_MSHRS),
      .WIDTH(FLIT_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_ren  (opq_pop),
      .i_raddr(opq_head),
      .o_rdata(op_rdata),
      .i_wen  (i_op_valid),
      .i_waddr(i_op_mshr),
      .i_wdata(i_op_flit)
  );

  // ===========================================================================
  // Issue stage 0: pick a read, a new operation or a compare retry
  // ===========================================================================
  logic       [    SLOTS-1:0] free_vec;
  logic       [   SLOT_W-1:0] free_slot;
  logic                       free_any;
  logic       [   SLOT_W-1:0] retry_slot;
  logic                       out_room;
  logic                       take_retry;
  logic                       take_op;
  logic                       take_read;
  logic                       prefer_read_r;
  logic       [OUT_CNT_W-1:0] ar_count;
  logic       [OUT_CNT_W-1:0] aw_count;
  logic       [OUT_CNT_W-1:0] w_count;

  logic                       s1_valid_r;
  issue_src_e                 s1_src_r;
  logic       [   SLOT_W-1:0] s1_slot_r;
  logic       [L2_MSHR_W-1:0] s1_mshr_r;
  mem_rd_t                    s1_rd_r;

  always_comb begin
    free_vec   = ~busy_r;
    free_slot  = '0;
    retry_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free_vec[s]) free_slot = SLOT_W'(s);
      if (retry_r[s]) retry_slot = SLOT_W'(s);
    end
  end

  assign free_any = (free_vec != '0);
  assign out_room = ((ar_count + OUT_CNT_W'(s1_valid_r)) < OUT_CNT_W'(OUT_DEPTH)) &&
      ((aw_count + OUT_CNT_W'(s1_valid_r)) < OUT_CNT_W'(OUT_DEPTH)) &&
      ((w_count + OUT_CNT_W'(s1_valid_r)) < OUT_CNT_W'(OUT_DEPTH)) && i_rst_n;

  // Retries hold their slot already; reads and new operations take turns
  assign take_retry = out_room && (retry_r != '0);
  assign take_op = out_room && !take_retry && free_any && !opq_empty &&
      (!i_rd_valid || !prefer_read_r);
  assign take_read = out_room && !take_retry && free_any && i_rd_valid && !take_op;
  assign opq_pop = take_op;
  assign o_rd_ready = take_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_read_r <= 1'b0;
      s1_valid_r    <= 1'b0;
    end else begin
      if (take_op) prefer_read_r <= 1'b1;
      else if (take_read) prefer_read_r <= 1'b0;
      s1_valid_r <= take_retry || take_op || take_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_retry) begin
      s1_src_r  <= IS_RETRY;
      s1_slot_r <= retry_slot;
    end else if (take_op) begin
      s1_src_r  <= IS_OP;
      s1_slot_r <= free_slot;
      s1_mshr_r <= opq_head;
    end else begin
      s1_src_r  <= IS_READ;
      s1_slot_r <= free_slot;
      s1_rd_r   <= i_rd;
    end
  end

  // ===========================================================================
  // Issue stage 1: build the transaction
  // ===========================================================================
  sys_ax_t                    ar_in;
  sys_ax_t                    aw_in;
  mem_w_t                     w_in;
  logic                       ar_push;
  logic                       aw_push;
  logic                       op_fp;
  logic                       op_store;
  logic    [SECTOR_IDX_W-1:0] op_sector;
  logic    [SECTOR_OFF_W-1:0] op_offset;
  logic    [SECTOR_OFF_W-1:0] pair_offset;
  logic    [      WORD_W-1:0] op_value;
  logic    [      WORD_W-1:0] op_compare;
  logic    [             7:0] op_strb;
  logic    [SECTOR_OFF_W-1:0] retry_pair;

  assign op_fp       = (op_rdata.hdr.kind == XREQ_ATOMIC) && is_fp(op_rdata.hdr.amo_op);
  assign op_store    = (op_rdata.hdr.kind == XREQ_STORE);
  assign op_sector   = low_sector(op_rdata.hdr.sector_mask);
  assign op_offset   = low_byte(op_rdata.hdr.byte_mask);
  assign op_strb     = op_rdata.hdr.amo_64 ? 8'hFF : 8'h0F;
  assign retry_pair  = offset_r[s1_slot_r] ^ SECTOR_OFF_W'(4);

  // A compare sends twice the operand size: the compare value on the
  // addressed word, the swap value on the other half. Addressed to the upper
  // half, it is a WRAP burst, as AXI requires of an AtomicCompare there.
  assign pair_offset = op_offset ^ (op_rdata.hdr.amo_64 ? SECTOR_OFF_W'(8) : SECTOR_OFF_W'(4));

  always_comb begin
    op_value   = op_rdata.hdr.amo_64 ? op_rdata.data[63:0] : {32'd0, op_rdata.data[31:0]};
    op_compare = op_rdata.hdr.amo_64 ? op_rdata.data[127:64] : {32'd0, op_rdata.data[95:64]};
    // AXI5 has CLR rather than AND, so the operand is inverted
    if (op_rdata.hdr.amo_op == AMO_AND) begin
      op_value = op_rdata.hdr.amo_64 ? ~op_value : {32'd0, ~op_value[31:0]};
    end
  end

  always_comb begin
    ar_in       = '0;
    ar_in.id    = s1_slot_r;
    ar_in.size  = AXI_SIZE_32B;
    ar_in.burst = AXI_BURST_INCR;
    ar_in.snoop = ACE_ARSNOOP_READ_ONCE;
    aw_in       = '0;
    aw_in.id    = s1_slot_r;
    aw_in.burst = AXI_BURST_INCR;
    w_in        = '0;
    w_in.last   = 1'b1;
    ar_push     = 1'b0;
    aw_push     = 1'b0;
    case (s1_src_r)
      IS_READ: begin
        ar_push    = s1_valid_r;
        ar_in.addr = {s1_rd_r.line, low_sector(s1_rd_r.sector_mask), SECTOR_OFF_W'(0)};
        ar_in.len  = 8'(high_sector(s1_rd_r.sector_mask) - low_sector(s1_rd_r.sector_mask));
      end
      IS_RETRY: begin
        aw_push = s1_valid_r;
        aw_in.addr = {line_r[s1_slot_r], sector_r[s1_slot_r], offset_r[s1_slot_r]};
        aw_in.size = 3'd3;
        aw_in.atop = ATOP_COMPARE;
        if (offset_r[s1_slot_r][2]) aw_in.burst = AXI_BURST_WRAP;
        w_in.data  = (SECTOR_W'(expect_r[s1_slot_r]) << (8 * offset_r[s1_slot_r])) |
            (SECTOR_W'(sum_r[s1_slot_r]) << (8 * retry_pair));
        w_in.strb  = (SECTOR_BYTES'(4'hF) << offset_r[s1_slot_r]) |
            (SECTOR_BYTES'(4'hF) << retry_pair);
      end
      default: begin
        if (op_fp) begin
          ar_push    = s1_valid_r;
          ar_in.addr = {op_rdata.hdr.line, op_sector, op_offset};
          ar_in.size = 3'd2;
        end else if (op_store) begin
          aw_push = s1_valid_r;
          aw_in.addr = {op_rdata.hdr.line, op_sector, SECTOR_OFF_W'(0)};
          aw_in.size = AXI_SIZE_32B;
          aw_in.snoop = (op_rdata.hdr.byte_mask == '1) ? ACE_AWSNOOP_WRITE_UNIQUE_FULL :
              ACE_AWSNOOP_WRITE_UNIQUE_PTL;
          w_in.data = op_rdata.data;
          w_in.strb = op_rdata.hdr.byte_mask;
        end else begin
          aw_push    = s1_valid_r;
          aw_in.addr = {op_rdata.hdr.line, op_sector, op_offset};
          aw_in.atop = atop_of(op_rdata.hdr.amo_op);
          if (op_rdata.hdr.amo_op == AMO_CAS) begin
            aw_in.size = op_rdata.hdr.amo_64 ? 3'd4 : 3'd3;
            if (op_rdata.hdr.amo_64 ? op_offset[3] : op_offset[2]) aw_in.burst = AXI_BURST_WRAP;
            w_in.data  = (SECTOR_W'(op_compare) << (8 * op_offset)) |
                (SECTOR_W'(op_value) << (8 * pair_offset));
            w_in.strb  = (SECTOR_BYTES'(op_strb) << op_offset) |
                (SECTOR_BYTES'(op_strb) << pair_offset);
          end else begin
            aw_in.size = op_rdata.hdr.amo_64 ? 3'd3 : 3'd2;
            w_in.data  = SECTOR_W'(op_value) << (8 * op_offset);
            w_in.strb  = SECTOR_BYTES'(op_strb) << op_offset;
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Channel buffers
  // ===========================================================================
  logic ar_empty;
  logic aw_empty;
  logic w_empty;

  pbl_fifo #(
      .WIDTH($bits(sys_ax_t)),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_push),
      .i_data (ar_in),
      .i_pop  (o_sys_arvalid && i_sys_arready),
      .o_data (o_sys_ar),
      .o_empty(ar_empty),
      .o_full (),
      .o_count(ar_count)
  );

  pbl_fifo #(
      .WIDTH($bits(sys_ax_t)),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (aw_in),
      .i_pop  (o_sys_awvalid && i_sys_awready),
      .o_data (o_sys_aw),
      .o_empty(aw_empty),
      .o_full (),
      .o_count(aw_count)
  );

  pbl_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (w_in),
      .i_pop  (o_sys_wvalid && i_sys_wready),
      .o_data (o_sys_w),
      .o_empty(w_empty),
      .o_full (),
      .o_count(w_count)
  );

  assign o_sys_arvalid = !ar_empty;
  assign o_sys_awvalid = !aw_empty;
  assign o_sys_wvalid  = !w_empty;

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [      SLOT_W-1:0] r_slot;
  logic                    r_is_fill;
  logic [SECTOR_IDX_W-1:0] r_sector;
  logic                    r_wanted;
  logic                    r_take;
  logic [      WORD_W-1:0] r_word;
  logic                    r_err;

  assign r_slot       = i_sys_r.id;
  assign r_is_fill    = (kind_r[r_slot] == SK_READ);
  assign r_sector     = sector_r[r_slot];
  assign r_wanted     = mask_r[r_slot][r_sector];
  assign r_err        = i_sys_r.resp[1];
  assign r_word       = WORD_W'(i_sys_r.data >> (8 * offset_r[r_slot]));

  // Every slot owns return space for its R data from issue on (four return
  // rows for a ReadOnce, the result registers for an atomic), so a beat never
  // waits on the fill path and never holds the shared R channel.
  assign o_sys_rready = i_rst_n;
  assign r_take       = i_sys_rvalid && o_sys_rready;

  // ===========================================================================
  // Return rows: ReadOnce beats wait here for the fill path
  // ===========================================================================
  localparam int RET_ROWS = SLOTS * NUM_SECTOR;
  localparam int RET_CNT_W = $clog2(RET_ROWS + 1);

  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [SECTOR_IDX_W-1:0] sector;
    logic                    err;
    logic                    last;
  } ret_entry_t;

  logic                       ret_push;
  ret_entry_t                 ret_in;
  ret_entry_t                 ret_head;
  logic                       ret_empty;
  logic                       ret_full;
  logic                       ret_pop;
  logic       [RET_CNT_W-1:0] ret_count;
  logic       [ SECTOR_W-1:0] ret_rdata;

  assign ret_push      = r_take && r_is_fill && r_wanted;
  assign ret_in.slot   = r_slot;
  assign ret_in.sector = r_sector;
  assign ret_in.err    = r_err;
  assign ret_in.last   = (r_sector == high_sector(mask_r[r_slot]));

  pbl_fifo #(
      .WIDTH($bits(ret_entry_t)),
      .DEPTH(RET_ROWS),
      .CNT_W(RET_CNT_W)
  ) u_ret_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ret_push),
      .i_data (ret_in),
      .i_pop  (ret_pop),
      .o_data (ret_head),
      .o_empty(ret_empty),
      .o_full (ret_full),
      .o_count(ret_count)
  );

  pbl_sram_2p #(
      .DEPTH(RET_ROWS),
      .WIDTH(SECTOR_W)
  ) u_ret_data (
      .i_clk  (i_clk),
      .i_ren  (ret_pop),
      .i_raddr({ret_head.slot, ret_head.sector}),
      .o_rdata(ret_rdata),
      .i_wen  (ret_push),
      .i_waddr({r_slot, r_sector}),
      .i_wdata(i_sys_r.data)
  );

  // Memory-port beats have the fill path first
  assign ret_pop = !ret_empty && i_fill_space[ret_head.sector] && !i_mem_r_take;

  logic                         r1_valid_r;
  logic                         r1_end_r;
  fill_hdr_t                    r1_hdr_r;
  logic      [SECTOR_IDX_W-1:0] r1_sector_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r1_end_r   <= 1'b0;
    end else begin
      r1_valid_r <= ret_pop;
      r1_end_r   <= ret_pop && ret_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_pop) begin
      r1_sector_r    <= ret_head.sector;
      r1_hdr_r.mshr  <= mshr_r[ret_head.slot];
      r1_hdr_r.err   <= ret_head.err;
      r1_hdr_r.row   <= row_r[ret_head.slot];
      r1_hdr_r.line  <= line_r[ret_head.slot];
      r1_hdr_r.dirty <= dirty_r[ret_head.slot][ret_head.sector];
    end
  end

  always_comb begin
    o_fill        = '0;
    o_fill.sector = r1_sector_r;
    o_fill.mshr   = r1_hdr_r.mshr;
    o_fill.err    = r1_hdr_r.err;
    o_fill.row    = r1_hdr_r.row;
    o_fill.line   = r1_hdr_r.line;
    o_fill.dirty  = r1_hdr_r.dirty;
    o_fill.data   = ret_rdata;
  end

  assign o_fill_valid = r1_valid_r;

  // A ReadOnce is done when its last beat leaves the return rows, ahead of
  // that sector's bank fill
  assign o_rd_done_valid = r1_end_r;
  assign o_rd_done_mshr = r1_hdr_r.mshr;

  // ===========================================================================
  // Floating-point adds
  // ===========================================================================
  logic                             fp_go;
  logic [   SLOT_W-1:0]             fp_slot;
  logic [         31:0]             fp_single;
  logic [         15:0]             fp_hi;
  logic [         15:0]             fp_lo;
  logic                             fp_done;
  // The binary16 lanes run in step with the binary32 adder
  // verilator lint_off UNUSEDSIGNAL
  logic                             fp_hi_valid;
  logic                             fp_lo_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                             fp_go_r;
  logic [         31:0]             fp_a_r;
  logic [         31:0]             fp_b_r;
  logic [FP_STAGES-1:0][SLOT_W-1:0] fp_pipe_slot_r;
  logic [FP_STAGES-1:0]             fp_pipe_half_r;

  always_comb begin
    fp_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (fp_want_r[s]) fp_slot = SLOT_W'(s);
    end
  end

  assign fp_go = (fp_want_r != '0);

  // The operands are registered ahead of the adders, because the slot pick and
  // the 16-way operand select leave no time for the exponent compare of the
  // first adder stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fp_go_r <= 1'b0;
    end else begin
      fp_go_r <= fp_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fp_go) begin
      fp_a_r <= expect_r[fp_slot];
      fp_b_r <= operand_r[fp_slot];
    end
  end

  pbl_l2_atomic_fadd #(
      .EXP_W(8),
      .MAN_W(23)
  ) u_fadd32 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fp_go_r),
      .i_a    (fp_a_r),
      .i_b    (fp_b_r),
      .o_valid(fp_done),
      .o_sum  (fp_single)
  );

  pbl_l2_atomic_fadd #(
      .EXP_W(5),
      .MAN_W(10)
  ) u_fadd16_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fp_go_r),
      .i_a    (fp_a_r[31:16]),
      .i_b    (fp_b_r[31:16]),
      .o_valid(fp_hi_valid),
      .o_sum  (fp_hi)
  );

  pbl_l2_atomic_fadd #(
      .EXP_W(5),
      .MAN_W(10)
  ) u_fadd16_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fp_go_r),
      .i_a    (fp_a_r[15:0]),
      .i_b    (fp_b_r[15:0]),
      .o_valid(fp_lo_valid),
      .o_sum  (fp_lo)
  );

  always_ff @(posedge i_clk) begin
    fp_pipe_slot_r <= {fp_pipe_slot_r[FP_STAGES-2:0], fp_slot};
    fp_pipe_half_r <= {fp_pipe_half_r[FP_STAGES-2:0], half_r[fp_slot]};
  end

  // ===========================================================================
  // Completion select
  // ===========================================================================
  logic              fin_any;
  logic [SLOT_W-1:0] fin_slot;
  logic              fin_go;
  logic              fin_rsp;

  always_comb begin
    fin_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (finish_r[s]) fin_slot = SLOT_W'(s);
    end
  end

  assign fin_any = (finish_r != '0);
  assign fin_rsp = (kind_r[fin_slot] != SK_WRITE);
  assign fin_go  = fin_any && i_done_ready && (!fin_rsp || i_rsp_ready) && i_rst_n;

  always_comb begin
    o_done_valid     = fin_go;
    o_done.mshr      = mshr_r[fin_slot];
    o_done.sector    = sector_r[fin_slot];
    o_done.err       = err_r[fin_slot];

    o_rsp_valid      = fin_go && fin_rsp;
    o_rsp            = '0;
    o_rsp.hdr.kind   = XRSP_ATOMIC;
    o_rsp.hdr.dst    = dst_r[fin_slot];
    o_rsp.hdr.slice  = i_slice_id;
    o_rsp.hdr.txn    = txn_r[fin_slot];
    o_rsp.hdr.sector = sector_r[fin_slot];
    o_rsp.hdr.err    = err_r[fin_slot] ? ERR_DATA : ERR_NONE;
    o_rsp.data[63:0] = wide_r[fin_slot] ? old_r[fin_slot] : {32'd0, old_r[fin_slot][31:0]};
  end

  assign o_wr_err = fin_go && (kind_r[fin_slot] == SK_WRITE) && err_r[fin_slot];
  assign o_rd_err = r1_valid_r && r1_hdr_r.err;
  assign o_err_addr = o_wr_err ? {line_r[fin_slot], LINE_OFF_W'(0)} :
      {r1_hdr_r.line, r1_sector_r, SECTOR_OFF_W'(0)};

  // ===========================================================================
  // Slot updates
  // ===========================================================================
  logic [SLOT_W-1:0] b_slot;
  logic              b_err;

  assign b_slot       = i_sys_b.id;
  assign b_err        = i_sys_b.resp[1];
  assign o_sys_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      finish_r  <= '0;
      fp_want_r <= '0;
      retry_r   <= '0;
      got_r_r   <= '0;
      got_b_r   <= '0;
    end else begin
      // Issue
      if (take_op || take_read) busy_r[free_slot] <= 1'b1;
      if (take_retry) retry_r[retry_slot] <= 1'b0;

      // Atomic and fp read data
      if (r_take && !r_is_fill) begin
        if (kind_r[r_slot] != SK_FREAD) got_r_r[r_slot] <= 1'b1;
        else if (r_err) finish_r[r_slot] <= 1'b1;
        else fp_want_r[r_slot] <= 1'b1;
      end

      // Write responses
      if (i_sys_bvalid) begin
        if (kind_r[b_slot] == SK_WRITE) finish_r[b_slot] <= 1'b1;
        else got_b_r[b_slot] <= 1'b1;
      end

      // Atomics with both responses in
      for (int s = 0; s < SLOTS; s++) begin
        if (busy_r[s] && got_r_r[s] && got_b_r[s]) begin
          got_r_r[s] <= 1'b0;
          got_b_r[s] <= 1'b0;
          if ((kind_r[s] == SK_FCMP) && !err_r[s] && (old_r[s][31:0] != expect_r[s])) begin
            fp_want_r[s] <= 1'b1;
          end else begin
            finish_r[s] <= 1'b1;
          end
        end
      end

      // A ReadOnce slot frees once its last beat has left the return rows
      if (ret_pop && ret_head.last) busy_r[ret_head.slot] <= 1'b0;

      // Adds
      if (fp_go) fp_want_r[fp_slot] <= 1'b0;
      if (fp_done) retry_r[fp_pipe_slot_r[FP_STAGES-1]] <= 1'b1;

      // Completion
      if (fin_go) begin
        finish_r[fin_slot] <= 1'b0;
        busy_r[fin_slot]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Slot contents from the issue stage
    if (s1_valid_r && (s1_src_r == IS_READ)) begin
      kind_r[s1_slot_r]   <= SK_READ;
      mshr_r[s1_slot_r]   <= s1_rd_r.mshr;
      line_r[s1_slot_r]   <= s1_rd_r.line;
      row_r[s1_slot_r]    <= s1_rd_r.row;
      mask_r[s1_slot_r]   <= s1_rd_r.sector_mask;
      dirty_r[s1_slot_r]  <= s1_rd_r.dirty_mask;
      sector_r[s1_slot_r] <= low_sector(s1_rd_r.sector_mask);
      offset_r[s1_slot_r] <= '0;
      err_r[s1_slot_r]    <= 1'b0;
    end
    if (s1_valid_r && (s1_src_r == IS_OP)) begin
      kind_r[s1_slot_r]    <= op_store ? SK_WRITE : (op_fp ? SK_FREAD : SK_AMO);
      mshr_r[s1_slot_r]    <= s1_mshr_r;
      line_r[s1_slot_r]    <= op_rdata.hdr.line;
      sector_r[s1_slot_r]  <= op_sector;
      offset_r[s1_slot_r]  <= op_offset;
      wide_r[s1_slot_r]    <= op_rdata.hdr.amo_64;
      half_r[s1_slot_r]    <= (op_rdata.hdr.amo_op == AMO_FADD16X2);
      dst_r[s1_slot_r]     <= op_rdata.hdr.src;
      txn_r[s1_slot_r]     <= op_rdata.hdr.txn;
      operand_r[s1_slot_r] <= op_rdata.data[31:0];
      err_r[s1_slot_r]     <= 1'b0;
    end
    if (s1_valid_r && (s1_src_r == IS_RETRY)) kind_r[s1_slot_r] <= SK_FCMP;

    // Responses
    if (r_take) begin
      if (!r_is_fill) old_r[r_slot] <= r_word;
      if (kind_r[r_slot] == SK_FREAD) expect_r[r_slot] <= r_word[31:0];
      if (r_err && !r_is_fill) err_r[r_slot] <= 1'b1;
      if (r_is_fill) sector_r[r_slot] <= r_sector + 1'b1;
    end
    if (i_sys_bvalid && b_err) err_r[b_slot] <= 1'b1;

    // A failed compare adds again to the value it found
    for (int s = 0; s < SLOTS; s++) begin
      if (busy_r[s] && got_r_r[s] && got_b_r[s] && (kind_r[s] == SK_FCMP) && !err_r[s] &&
          (old_r[s][31:0] != expect_r[s])) begin
        expect_r[s] <= old_r[s][31:0];
      end
    end
    if (fp_done) begin
      sum_r[fp_pipe_slot_r[FP_STAGES-1]] <= fp_pipe_half_r[FP_STAGES-1] ? {fp_hi, fp_lo} : fp_single;
    end
  end

  // ===========================================================================
  // Buckets held by write-throughs and atomics
  // ===========================================================================
  always_comb begin
    o_bucket_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (busy_r[s] && (kind_r[s] != SK_READ)) o_bucket_busy[bucket_of(line_r[s])] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_opq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !opq_full);
  a_r_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_rvalid |-> busy_r[r_slot]);
  a_b_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sys_bvalid |-> (busy_r[b_slot] && (kind_r[b_slot] != SK_READ) &&
      (kind_r[b_slot] != SK_FREAD)));
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (r_take && r_is_fill) |-> (i_sys_r.last == (r_sector == high_sector(
      mask_r[r_slot]
  ))));
  a_r_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (r_take && !r_is_fill) |-> i_sys_r.last);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_arvalid && !i_sys_arready) |=> (o_sys_arvalid && $stable(
      o_sys_ar
  )));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_awvalid && !i_sys_awready) |=> (o_sys_awvalid && $stable(
      o_sys_aw
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_wvalid && !i_sys_wready) |=> (o_sys_wvalid && $stable(
      o_sys_w
  )));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ar_push |-> (ar_count < OUT_CNT_W'(OUT_DEPTH))) and
      (aw_push |-> (aw_count < OUT_CNT_W'(OUT_DEPTH))));
  a_r_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_rvalid |-> o_sys_rready);
  a_ret_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_push |-> !ret_full);
  a_ret_slot_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_pop |-> (busy_r[ret_head.slot] && (kind_r[ret_head.slot] == SK_READ)));

  // A return row is written only while empty
  logic [RET_ROWS-1:0] ret_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_held_r <= '0;
    end else begin
      if (ret_push) ret_held_r[{r_slot, r_sector}] <= 1'b1;
      if (ret_pop) ret_held_r[{ret_head.slot, ret_head.sector}] <= 1'b0;
    end
  end

  a_ret_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_push |-> !ret_held_r[{
    r_slot, r_sector
  }]);
  a_ret_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ret_count) == $countones(
      ret_held_r
  ));
  a_rd_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> ((i_rd.sector_mask != '0) && (i_rd.dirty_mask == '0)));

  // Reads that widen one MSHR take slots of their own and never share a
  // sector with a ReadOnce of that MSHR still in flight
  logic read_overlap;

  always_comb begin
    read_overlap = s1_valid_r && (s1_src_r == IS_READ) && (s1_rd_r.mshr == i_rd.mshr) &&
        ((s1_rd_r.sector_mask & i_rd.sector_mask) != '0);
    for (int s = 0; s < SLOTS; s++) begin
      if (busy_r[s] && !(s1_valid_r && (SLOT_W'(s) == s1_slot_r)) && (kind_r[s] == SK_READ) &&
          (mshr_r[s] == i_rd.mshr) && ((mask_r[s] & i_rd.sector_mask) != '0)) begin
        read_overlap = 1'b1;
      end
    end
  end

  a_one_read_per_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_read |-> !read_overlap);
`endif

endmodule
