// =============================================================================
// pbl_l2_tag_park.sv
// Park state of the slice partition queues
// =============================================================================

module pbl_l2_tag_park
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Park from T4
    input  logic                               i_park_valid,
    input  logic  [   PART_W-1:0]              i_park_part,
    input  park_e                              i_park_reason,
    // Resources
    input  logic  [ NUM_PART-1:0][L2_MSHR_W:0] i_part_cnt,
    input  logic  [ NUM_PART-1:0][QUOTA_W-1:0] i_quota,
    input  logic  [  L2_MSHR_W:0]              i_free_cnt,
    input  logic  [TGT_CNT_W-1:0]              i_tgt_free_cnt,
    input  logic  [  WBB_IDX_W:0]              i_wb_free_cnt,
    input  logic                               i_freed,
    input  logic                               i_pw_release,
    input  logic  [ NUM_PART-1:0][L2_WAYS-1:0] i_way_mask,
    input  logic  [  L2_WAYS-1:0]              i_frozen_ways,
    // Queues held
    output logic  [ NUM_PART-1:0]              o_paused
);

  logic  [NUM_PART-1:0]              paused_r;
  park_e [NUM_PART-1:0]              reason_r;
  logic                              pw_release_last_r;
  logic  [         2:0]              freed_hist_r;
  logic  [         2:0]              cfg_hist_r;
  logic                              cfg_change;
  logic  [NUM_PART-1:0][L2_WAYS-1:0] way_mask_r;
  logic  [ L2_WAYS-1:0]              frozen_r;
  logic  [NUM_PART-1:0]              wake;

  assign cfg_change = (way_mask_r != i_way_mask) || (frozen_r != i_frozen_ways);

  // ---------------------------------------------------------------------------
  // Wake conditions
  // ---------------------------------------------------------------------------
  // Edge-woken reasons also look back over the cycles between the lookup and
  // the park in T4: one cycle for pending writes (looked up in T3) and three
  // for ways (MSHR-owned ways are looked up in T1)
  function automatic logic wake_for(input park_e reason, input int part);
    case (reason)
      PARK_QUOTA: return i_part_cnt[part] < (L2_MSHR_W + 1)'(i_quota[part]);
      PARK_MSHR:  return i_free_cnt != '0;
      PARK_POOL:  return i_tgt_free_cnt != '0;
      PARK_WBB:   return i_wb_free_cnt != '0;
      PARK_NOWAY: return i_freed || cfg_change || (freed_hist_r != '0) || (cfg_hist_r != '0);
      default:    return i_pw_release || pw_release_last_r;
    endcase
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) wake[p] = wake_for(reason_r[p], p);
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r          <= '0;
      pw_release_last_r <= 1'b0;
      freed_hist_r      <= '0;
      cfg_hist_r        <= '0;
    end else begin
      pw_release_last_r <= i_pw_release;
      freed_hist_r      <= {freed_hist_r[1:0], i_freed};
      cfg_hist_r        <= {cfg_hist_r[1:0], cfg_change};
      for (int p = 0; p < NUM_PART; p++) begin
        if (paused_r[p] && wake[p]) paused_r[p] <= 1'b0;
      end
      if (i_park_valid) paused_r[i_park_part] <= !wake_for(i_park_reason, int'(i_park_part));
    end
  end

  always_ff @(posedge i_clk) begin
    way_mask_r <= i_way_mask;
    frozen_r   <= i_frozen_ways;
    if (i_park_valid) reason_r[i_park_part] <= i_park_reason;
  end

  assign o_paused = paused_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_park_from_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> !paused_r[i_park_part]);
`endif

endmodule
