// =============================================================================
// pbl_regs.sv
// APB4 configuration, status and error registers
// =============================================================================

module pbl_regs
  import pbl_pkg::*;
  import pbl_reconfig_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       NUM_SM     = 16,
    parameter int       NUM_SLICE  = 16,
    parameter int       SLICE_SETS = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // APB4 slave
    input  logic                         i_apb_psel,
    input  logic                         i_apb_penable,
    input  logic                         i_apb_pwrite,
    input  logic      [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic      [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic      [APB_DATA_W/8-1:0] i_apb_pstrb,
    // Every register is open to every privilege level, so PPROT is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [             2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                         o_apb_pready,
    output logic                         o_apb_pslverr,
    // Shadow configuration and requests to the sequencer
    output shadow_t                      o_shadow,
    output logic                         o_commit_req,
    output logic                         o_maint_req,
    output sw_maint_t                    o_maint,
    // Sequencer status
    input  cfg_t                         i_live,
    input  logic                         i_busy,
    input  logic                         i_commit_busy,
    input  step_e                        i_step,
    input  rc_err_e                      i_err,
    input  logic                         i_commit_done,
    input  logic                         i_maint_done,
    input  logic                         i_reject,
    input  logic                         i_host_hold,
    input  logic                         i_host_idle,
    // Unit status and events
    input  logic                         i_init_done,
    input  l2_evt_t   [   NUM_SLICE-1:0] i_slice_evt,
    output logic                         o_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOST_PART = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SM_PART0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SM_PART1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARVEOUT0 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARVEOUT1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUOTA = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUCKET = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_LO_LO = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_LO_HI = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_HI_LO = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_HI_HI = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_COUNT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_ADDR_LO = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_ADDR_HI = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_INFO = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_ADDR_LO = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_ADDR_HI = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_INFO = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h200;
  // Live copies sit at the shadow offset plus this
  localparam logic [APB_ADDR_W-1:0] ADDR_LIVE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_FIRST = ADDR_HOST_PART;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_LAST = ADDR_BUCKET + 12'h01C;

  localparam logic [31:0] ID_VALUE = 32'h5042_4C32;

  localparam int IRQ_DATA_UNCORR = 0;
  localparam int IRQ_TAG_UNCORR = 1;
  localparam int IRQ_MEM_RD_ERR = 2;
  localparam int IRQ_MEM_WR_ERR = 3;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_MAINT_DONE = 5;
  localparam int IRQ_REJECT = 6;
  localparam int NUM_IRQ = 7;

  // Fields of a MAINT_CMD word
  localparam int MCMD_ACT = 4;
  localparam int MCMD_PART = 8;
  // Line address bits held in MAINT_*_LO, the rest in MAINT_*_HI
  localparam int LINE_LO_W = APB_DATA_W - LINE_OFF_W;
  localparam int LINE_HI_W = LINE_ADDR_W - LINE_LO_W;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  shadow_t                            shadow_r;
  logic       [LINE_ADDR_W-1:0]       maint_lo_r;
  logic       [LINE_ADDR_W-1:0]       maint_hi_r;
  logic       [MAINT_SEL_W-1:0]       maint_sel_r;
  maint_act_e                         maint_act_r;
  logic       [     PART_W-1:0]       maint_part_r;
  logic       [    NUM_IRQ-1:0]       irq_status_r;
  logic       [    NUM_IRQ-1:0]       irq_enable_r;
  logic       [           31:0]       ecc_count_r;
  logic                               ecc_valid_r;
  logic                               ecc_is_tag_r;
  logic       [       PA_W-1:0]       ecc_addr_r;
  logic       [            7:0]       ecc_syndrome_r;
  logic                               mem_valid_r;
  logic                               mem_is_write_r;
  logic       [    SLICE_W-1:0]       mem_slice_r;
  logic       [       PA_W-1:0]       mem_addr_r;
  logic       [   NUM_PART-1:0][31:0] hit_count_r;
  logic       [   NUM_PART-1:0][31:0] miss_count_r;
  logic                               ready_r;

  l2_evt_t    [  NUM_SLICE-1:0]       evt_r;

  // ---------------------------------------------------------------------------
  // Configuration word layout, shared by the shadow and live copies
  // ---------------------------------------------------------------------------
  function automatic shadow_t shadow_of(input cfg_t cfg);
    shadow_t shadow;
    shadow.bucket_slice = cfg.bucket_slice;
    shadow.way_mask     = cfg.way_mask;
    shadow.quota        = cfg.quota;
    shadow.sm_part      = cfg.sm_part;
    shadow.host_part    = cfg.host_part;
    for (int sm = 0; sm < MAX_SM; sm++) shadow.carveout[sm] = CARVE_CODE_W'(cfg.carveout[sm]);
    return shadow;
  endfunction

  // Offset relative to the shadow block; hit is low for a hole
  function automatic logic [32:0] cfg_word(input shadow_t cfg, input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] word;
    logic        hit;
    word = '0;
    hit  = 1'b1;
    case (addr) inside
      ADDR_HOST_PART: word[PART_W-1:0] = cfg.host_part;
      ADDR_SM_PART0, ADDR_SM_PART1: begin
        for (int field = 0; field < 8; field++) begin
          if (field + (addr[2] ? 8 : 0) < NUM_SM) begin
            word[field*4+:PART_W] = cfg.sm_part[field+(addr[2]?8 : 0)];
          end
        end
      end
      ADDR_CARVEOUT0, ADDR_CARVEOUT1: begin
        for (int field = 0; field < 8; field++) begin
          if (field + (addr[2] ? 8 : 0) < NUM_SM) begin
            word[field*4+:CARVE_CODE_W] = cfg.carveout[field+(addr[2]?8 : 0)];
          end
        end
      end
      [ADDR_WAY_MASK : ADDR_WAY_MASK + 12'h01C]: word[L2_WAYS-1:0] = cfg.way_mask[addr[4:2]];
      [ADDR_QUOTA : ADDR_QUOTA + 12'h01C]: word[QUOTA_W-1:0] = cfg.quota[addr[4:2]];
      [ADDR_BUCKET : ADDR_BUCKET + 12'h01C]: begin
        for (int field = 0; field < 8; field++) begin
          word[field*4+:SLICE_W] = cfg.bucket_slice[{addr[4:2], 3'(field)}];
        end
      end
      default: hit = 1'b0;
    endcase
    return {hit, word};
  endfunction

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  logic                  access;
  logic                  wr_access;
  logic                  rd_access;
  logic [          31:0] rdata;
  logic [          31:0] rdata_r;
  logic                  addr_hit;
  logic                  addr_writable;
  logic                  addr_shadow;
  logic [          31:0] wmask;
  logic [          31:0] wdata_merged;
  logic [APB_ADDR_W-1:0] live_addr;
  logic [          32:0] shadow_word;
  logic [          32:0] live_word;
  logic [          31:0] maint_cmd_word;
  logic [          31:0] maint_lo_word;
  logic [          31:0] maint_hi_word;

  assign access    = i_apb_psel && i_apb_penable && o_apb_pready;
  assign wr_access = access && i_apb_pwrite;
  assign rd_access = access && !i_apb_pwrite;

  always_comb begin
    for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
      wmask[byte_idx*8+:8] = {8{i_apb_pstrb[byte_idx]}};
    end
  end

  assign live_addr   = i_apb_paddr & ~ADDR_LIVE;
  assign shadow_word = cfg_word(shadow_r, i_apb_paddr);
  assign live_word   = cfg_word(shadow_of(i_live), live_addr);

  always_comb begin
    maint_cmd_word                    = '0;
    maint_cmd_word[MAINT_SEL_W-1:0]   = maint_sel_r;
    maint_cmd_word[MCMD_ACT]          = maint_act_r;
    maint_cmd_word[MCMD_PART+:PART_W] = maint_part_r;
    maint_lo_word                     = {maint_lo_r[LINE_LO_W-1:0], LINE_OFF_W'(0)};
    maint_hi_word                     = {maint_hi_r[LINE_LO_W-1:0], LINE_OFF_W'(0)};
  end

  always_comb begin
    rdata         = '0;
    addr_hit      = 1'b1;
    addr_writable = 1'b0;
    addr_shadow   = 1'b0;
    case (i_apb_paddr) inside
      ADDR_ID:          rdata = ID_VALUE;
      ADDR_BUILD: begin
        rdata[7:0]   = 8'(NUM_SM);
        rdata[15:8]  = 8'(NUM_SLICE);
        rdata[27:16] = 12'(SLICE_SETS);
        rdata[31]    = (VARIANT == VARIANT_I);
      end
      ADDR_STATUS: begin
        rdata[0]    = i_init_done;
        rdata[1]    = i_busy;
        rdata[2]    = i_host_hold;
        rdata[3]    = i_host_hold && i_host_idle;
        rdata[7:4]  = i_step;
        rdata[11:8] = i_err;
      end
      ADDR_COMMIT:      addr_writable = 1'b1;
      ADDR_IRQ_STATUS: begin
        rdata[NUM_IRQ-1:0] = irq_status_r;
        addr_writable      = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        rdata[NUM_IRQ-1:0] = irq_enable_r;
        addr_writable      = 1'b1;
      end
      [ADDR_CFG_FIRST : ADDR_CFG_LAST]: begin
        rdata         = shadow_word[31:0];
        addr_hit      = shadow_word[32];
        addr_writable = 1'b1;
        addr_shadow   = 1'b1;
      end
      [ADDR_CFG_FIRST + ADDR_LIVE : ADDR_CFG_LAST + ADDR_LIVE]: begin
        rdata    = live_word[31:0];
        addr_hit = live_word[32];
      end
      ADDR_MAINT_LO_LO: begin
        rdata         = maint_lo_word;
        addr_writable = 1'b1;
      end
      ADDR_MAINT_LO_HI: begin
        rdata[LINE_HI_W-1:0] = maint_lo_r[LINE_ADDR_W-1:LINE_LO_W];
        addr_writable        = 1'b1;
      end
      ADDR_MAINT_HI_LO: begin
        rdata         = maint_hi_word;
        addr_writable = 1'b1;
      end
      ADDR_MAINT_HI_HI: begin
        rdata[LINE_HI_W-1:0] = maint_hi_r[LINE_ADDR_W-1:LINE_LO_W];
        addr_writable        = 1'b1;
      end
      ADDR_MAINT_CMD: begin
        rdata         = maint_cmd_word;
        addr_writable = 1'b1;
      end
      ADDR_ECC_COUNT: begin
        rdata         = ecc_count_r;
        addr_writable = 1'b1;
      end
      ADDR_ECC_ADDR_LO: rdata = ecc_addr_r[31:0];
      ADDR_ECC_ADDR_HI: rdata[PA_W-33:0] = ecc_addr_r[PA_W-1:32];
      ADDR_ECC_INFO: begin
        rdata[7:0]    = ecc_syndrome_r;
        rdata[8]      = ecc_valid_r;
        rdata[9]      = ecc_is_tag_r;
        addr_writable = 1'b1;
      end
      ADDR_MEM_ADDR_LO: rdata = mem_addr_r[31:0];
      ADDR_MEM_ADDR_HI: rdata[PA_W-33:0] = mem_addr_r[PA_W-1:32];
      ADDR_MEM_INFO: begin
        rdata[0]      = mem_valid_r;
        rdata[1]      = mem_is_write_r;
        rdata[5:2]    = mem_slice_r;
        addr_writable = 1'b1;
      end
      [ADDR_COUNTERS : ADDR_COUNTERS + 12'h03C]: begin
        rdata = i_apb_paddr[2] ? miss_count_r[i_apb_paddr[5:3]] : hit_count_r[i_apb_paddr[5:3]];
      end
      default:          addr_hit = 1'b0;
    endcase
    if (!addr_hit) rdata = '0;
  end

  // Read data is taken in the setup phase, where the address is already
  // stable, so the register decode is not on the path from PADDR to PRDATA.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_apb_psel && !access) begin
      rdata_r <= rdata;
    end
  end

  // Shadow writes are refused while a commit reads the shadow set
  logic wr_refused;
  logic wr_ok;

  assign wr_refused    = !addr_hit || !addr_writable || (addr_shadow && i_commit_busy);
  assign wr_ok         = wr_access && !wr_refused;
  assign wdata_merged  = i_apb_pwdata & wmask;

  assign o_apb_pready  = ready_r && i_rst_n;
  assign o_apb_prdata  = rd_access ? rdata_r : '0;
  assign o_apb_pslverr = access && (!addr_hit || (i_apb_pwrite && wr_refused));

  // ---------------------------------------------------------------------------
  // Shadow configuration and maintenance arguments
  // ---------------------------------------------------------------------------
  function automatic shadow_t shadow_reset();
    shadow_t shadow;
    shadow = '0;
    shadow.way_mask[0] = '1;
    shadow.quota[0]    = QUOTA_W'(L2_MSHRS);
    for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
      shadow.bucket_slice[bucket] = SLICE_W'(bucket % NUM_SLICE);
    end
    return shadow;
  endfunction

  logic [LINE_LO_W-1:0] maint_lo_next;
  logic [LINE_LO_W-1:0] maint_hi_next;
  logic [         31:0] maint_cmd_next;

  assign maint_lo_next = wdata_merged[31:LINE_OFF_W] |
      (maint_lo_r[LINE_LO_W-1:0] & ~wmask[31:LINE_OFF_W]);
  assign maint_hi_next = wdata_merged[31:LINE_OFF_W] |
      (maint_hi_r[LINE_LO_W-1:0] & ~wmask[31:LINE_OFF_W]);
  assign maint_cmd_next = wdata_merged | (maint_cmd_word & ~wmask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r     <= shadow_reset();
      maint_lo_r   <= '0;
      maint_hi_r   <= '0;
      maint_sel_r  <= '0;
      maint_act_r  <= MACT_CLEAN;
      maint_part_r <= '0;
      irq_enable_r <= '0;
      ready_r      <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      if (wr_ok) begin
        case (i_apb_paddr) inside
          ADDR_IRQ_ENABLE:
          irq_enable_r <= NUM_IRQ'(wdata_merged) | (irq_enable_r & ~NUM_IRQ'(wmask));
          ADDR_HOST_PART: begin
            if (i_apb_pstrb[0]) shadow_r.host_part <= i_apb_pwdata[PART_W-1:0];
          end
          ADDR_SM_PART0, ADDR_SM_PART1: begin
            for (int field = 0; field < 8; field++) begin
              if (i_apb_pstrb[field/2] && (field + (i_apb_paddr[2] ? 8 : 0) < NUM_SM)) begin
                shadow_r.sm_part[field+(i_apb_paddr[2]?8 : 0)] <= i_apb_pwdata[field*4+:PART_W];
              end
            end
          end
          ADDR_CARVEOUT0, ADDR_CARVEOUT1: begin
            for (int field = 0; field < 8; field++) begin
              if (i_apb_pstrb[field/2] && (field + (i_apb_paddr[2] ? 8 : 0) < NUM_SM)) begin
                shadow_r.carveout[field+(i_apb_paddr[2]?8 : 0)] <=
                    i_apb_pwdata[field*4+:CARVE_CODE_W];
              end
            end
          end
          [ADDR_WAY_MASK : ADDR_WAY_MASK + 12'h01C]: begin
            for (int byte_idx = 0; byte_idx < 2; byte_idx++) begin
              if (i_apb_pstrb[byte_idx]) begin
                shadow_r.way_mask[i_apb_paddr[4:2]][byte_idx*8+:8] <= i_apb_pwdata[byte_idx*8+:8];
              end
            end
          end
          [ADDR_QUOTA : ADDR_QUOTA + 12'h01C]: begin
            if (i_apb_pstrb[0]) shadow_r.quota[i_apb_paddr[4:2]] <= i_apb_pwdata[QUOTA_W-1:0];
          end
          [ADDR_BUCKET : ADDR_BUCKET + 12'h01C]: begin
            for (int field = 0; field < 8; field++) begin
              if (i_apb_pstrb[field/2]) begin
                shadow_r.bucket_slice[{
                  i_apb_paddr[4:2], 3'(field)
                }] <= i_apb_pwdata[field*4+:SLICE_W];
              end
            end
          end
          ADDR_MAINT_LO_LO: maint_lo_r[LINE_LO_W-1:0] <= maint_lo_next;
          ADDR_MAINT_LO_HI: begin
            if (i_apb_pstrb[0]) maint_lo_r[LINE_ADDR_W-1:LINE_LO_W] <= i_apb_pwdata[LINE_HI_W-1:0];
          end
          ADDR_MAINT_HI_LO: maint_hi_r[LINE_LO_W-1:0] <= maint_hi_next;
          ADDR_MAINT_HI_HI: begin
            if (i_apb_pstrb[0]) maint_hi_r[LINE_ADDR_W-1:LINE_LO_W] <= i_apb_pwdata[LINE_HI_W-1:0];
          end
          ADDR_MAINT_CMD: begin
            maint_sel_r  <= maint_cmd_next[MAINT_SEL_W-1:0];
            maint_act_r  <= maint_act_e'(maint_cmd_next[MCMD_ACT]);
            maint_part_r <= maint_cmd_next[MCMD_PART+:PART_W];
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests to the sequencer, in the cycle of the write
  // ---------------------------------------------------------------------------
  assign o_commit_req    = wr_ok && (i_apb_paddr == ADDR_COMMIT) && wdata_merged[0];
  assign o_maint_req     = wr_ok && (i_apb_paddr == ADDR_MAINT_CMD);
  assign o_maint.sel     = maint_cmd_next[MAINT_SEL_W-1:0];
  assign o_maint.act     = maint_act_e'(maint_cmd_next[MCMD_ACT]);
  assign o_maint.part    = maint_cmd_next[MCMD_PART+:PART_W];
  assign o_maint.line_lo = maint_lo_r;
  assign o_maint.line_hi = maint_hi_r;
  assign o_shadow        = shadow_r;

  // ---------------------------------------------------------------------------
  // Event capture, one cycle after the slices
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= i_slice_evt;
    end
  end

  localparam int TREE_IN = 16;
  localparam int TREE_W = 5;

  // Balanced four-level sum, so the count does not ripple through every slice
  function automatic logic [TREE_W-1:0] count_ones(input logic [TREE_IN-1:0] bits);
    logic [7:0][1:0] level1;
    logic [3:0][2:0] level2;
    logic [1:0][3:0] level3;
    for (int idx = 0; idx < 8; idx++) level1[idx] = 2'(bits[2*idx]) + 2'(bits[2*idx+1]);
    for (int idx = 0; idx < 4; idx++) level2[idx] = 3'(level1[2*idx]) + 3'(level1[2*idx+1]);
    for (int idx = 0; idx < 2; idx++) level3[idx] = 4'(level2[2*idx]) + 4'(level2[2*idx+1]);
    return TREE_W'(level3[0]) + TREE_W'(level3[1]);
  endfunction

  logic [ TREE_IN-1:0]              data_corr_vec;
  logic [ TREE_IN-1:0]              tag_corr_vec;
  logic [NUM_PART-1:0][TREE_IN-1:0] hit_vec;
  logic [NUM_PART-1:0][TREE_IN-1:0] miss_vec;
  logic [ TREE_IN-1:0]              data_corr_vec_r;
  logic [ TREE_IN-1:0]              tag_corr_vec_r;
  logic [NUM_PART-1:0][TREE_IN-1:0] hit_vec_r;
  logic [NUM_PART-1:0][TREE_IN-1:0] miss_vec_r;
  logic [    TREE_W:0]              corr_sum;
  logic [NUM_PART-1:0][ TREE_W-1:0] hit_sum;
  logic [NUM_PART-1:0][ TREE_W-1:0] miss_sum;
  logic                             any_data_uncorr;
  logic                             any_tag_uncorr;
  logic                             any_rd_err;
  logic                             any_wr_err;
  logic [    PA_W-1:0]              first_ecc_addr;
  logic [         7:0]              first_ecc_syndrome;
  logic                             first_ecc_is_tag;
  logic [    PA_W-1:0]              first_mem_addr;
  logic                             first_mem_is_write;
  logic [ SLICE_W-1:0]              first_mem_slice;

  // ---------------------------------------------------------------------------
  // Event counts, one more stage for the sums
  // ---------------------------------------------------------------------------
  always_comb begin
    data_corr_vec = '0;
    tag_corr_vec  = '0;
    hit_vec       = '0;
    miss_vec      = '0;
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      data_corr_vec[slice] = evt_r[slice].data_corr;
      tag_corr_vec[slice]  = evt_r[slice].tag_corr;
      for (int part = 0; part < NUM_PART; part++) begin
        hit_vec[part][slice]  = evt_r[slice].hit && (evt_r[slice].part == PART_W'(part));
        miss_vec[part][slice] = evt_r[slice].miss && (evt_r[slice].part == PART_W'(part));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_corr_vec_r <= '0;
      tag_corr_vec_r  <= '0;
      hit_vec_r       <= '0;
      miss_vec_r      <= '0;
    end else begin
      data_corr_vec_r <= data_corr_vec;
      tag_corr_vec_r  <= tag_corr_vec;
      hit_vec_r       <= hit_vec;
      miss_vec_r      <= miss_vec;
    end
  end

  always_comb begin
    corr_sum = (TREE_W + 1)'(count_ones(data_corr_vec_r)) +
        (TREE_W + 1)'(count_ones(tag_corr_vec_r));
    for (int part = 0; part < NUM_PART; part++) begin
      hit_sum[part]  = count_ones(hit_vec_r[part]);
      miss_sum[part] = count_ones(miss_vec_r[part]);
    end
  end

  // ---------------------------------------------------------------------------
  // First-error capture
  // ---------------------------------------------------------------------------
  always_comb begin
    any_data_uncorr    = 1'b0;
    any_tag_uncorr     = 1'b0;
    any_rd_err         = 1'b0;
    any_wr_err         = 1'b0;
    first_ecc_addr     = '0;
    first_ecc_syndrome = '0;
    first_ecc_is_tag   = 1'b0;
    first_mem_addr     = '0;
    first_mem_is_write = 1'b0;
    first_mem_slice    = '0;
    for (int slice = NUM_SLICE - 1; slice >= 0; slice--) begin
      any_data_uncorr = any_data_uncorr || evt_r[slice].data_uncorr;
      any_tag_uncorr = any_tag_uncorr || evt_r[slice].tag_uncorr;
      any_rd_err = any_rd_err || evt_r[slice].mem_rd_err;
      any_wr_err = any_wr_err || evt_r[slice].mem_wr_err;
      if (evt_r[slice].data_uncorr || evt_r[slice].tag_uncorr) begin
        first_ecc_addr     = evt_r[slice].ecc_addr;
        first_ecc_syndrome = evt_r[slice].ecc_syndrome;
        first_ecc_is_tag   = !evt_r[slice].data_uncorr;
      end
      if (evt_r[slice].mem_rd_err || evt_r[slice].mem_wr_err) begin
        first_mem_addr     = evt_r[slice].mem_err_addr;
        first_mem_is_write = !evt_r[slice].mem_rd_err;
        first_mem_slice    = SLICE_W'(slice);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error logs, counters and interrupt status
  // ---------------------------------------------------------------------------
  logic [NUM_IRQ-1:0] irq_set;
  logic               ecc_clear;
  logic               mem_clear;
  logic               count_clear;
  logic               irq_clear;

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_DATA_UNCORR] = any_data_uncorr;
    irq_set[IRQ_TAG_UNCORR]  = any_tag_uncorr;
    irq_set[IRQ_MEM_RD_ERR]  = any_rd_err;
    irq_set[IRQ_MEM_WR_ERR]  = any_wr_err;
    irq_set[IRQ_COMMIT_DONE] = i_commit_done;
    irq_set[IRQ_MAINT_DONE]  = i_maint_done;
    irq_set[IRQ_REJECT]      = i_reject;
  end
  assign ecc_clear   = wr_ok && (i_apb_paddr == ADDR_ECC_INFO);
  assign mem_clear   = wr_ok && (i_apb_paddr == ADDR_MEM_INFO);
  assign count_clear = wr_ok && (i_apb_paddr == ADDR_ECC_COUNT);
  assign irq_clear   = wr_ok && (i_apb_paddr == ADDR_IRQ_STATUS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      ecc_count_r    <= '0;
      ecc_valid_r    <= 1'b0;
      ecc_is_tag_r   <= 1'b0;
      ecc_addr_r     <= '0;
      ecc_syndrome_r <= '0;
      mem_valid_r    <= 1'b0;
      mem_is_write_r <= 1'b0;
      mem_slice_r    <= '0;
      mem_addr_r     <= '0;
      hit_count_r    <= '0;
      miss_count_r   <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~(irq_clear ? NUM_IRQ'(wdata_merged) : '0)) | irq_set;

      if (count_clear) begin
        ecc_count_r <= '0;
      end else if (ecc_count_r <= (32'hFFFF_FFFF - 32'(corr_sum))) begin
        ecc_count_r <= ecc_count_r + 32'(corr_sum);
      end else begin
        ecc_count_r <= 32'hFFFF_FFFF;
      end

      if (ecc_clear) begin
        ecc_valid_r <= 1'b0;
      end else if (!ecc_valid_r && (any_data_uncorr || any_tag_uncorr)) begin
        ecc_valid_r    <= 1'b1;
        ecc_is_tag_r   <= first_ecc_is_tag;
        ecc_addr_r     <= first_ecc_addr;
        ecc_syndrome_r <= first_ecc_syndrome;
      end

      if (mem_clear) begin
        mem_valid_r <= 1'b0;
      end else if (!mem_valid_r && (any_rd_err || any_wr_err)) begin
        mem_valid_r    <= 1'b1;
        mem_is_write_r <= first_mem_is_write;
        mem_slice_r    <= first_mem_slice;
        mem_addr_r     <= first_mem_addr;
      end

      for (int part = 0; part < NUM_PART; part++) begin
        hit_count_r[part]  <= hit_count_r[part] + 32'(hit_sum[part]);
        miss_count_r[part] <= miss_count_r[part] + 32'(miss_sum[part]);
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_apb_psel && i_apb_penable) |-> $past(
      i_apb_psel
  ));
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_apb_psel && !i_apb_penable) |=> (i_apb_paddr == $past(
      i_apb_paddr
  )));

  // Ready is low in every reset cycle and high from the second cycle after it
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);
  a_pready_after_reset :
  assert property (@(posedge i_clk) i_rst_n && past_rst_n |-> o_apb_pready);

  a_shadow_frozen_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) $past(
      i_commit_busy
  ) |-> $stable(
      shadow_r
  ));
  a_request_when_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_commit_req || o_maint_req) |-> wr_access && !o_apb_pslverr);
`endif

endmodule
