// =============================================================================
// pbl_l1_lines.sv
// L1 line-valid and epoch flops with scrub
// =============================================================================

module pbl_l1_lines
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
#(
    parameter int NUM_SETS   = L1_SETS,
    parameter int NUM_WAYS   = L1_WAYS,
    parameter int SET_W      = L1_SET_W,
    parameter int WAY_W      = L1_WAY_W,
    parameter int GROUP_SETS = SCRUB_SETS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Epoch and scrub walk
    input  logic [      EPOCH_W-1:0]              i_epoch,
    input  logic [SCRUB_GROUP_W-1:0]              i_scrub_group,
    // Ways entering or leaving the carveout
    input  logic [     NUM_WAYS-1:0]              i_way_clear,
    // Install that opens a line, from P3
    input  logic                                  i_open_valid,
    input  logic [        SET_W-1:0]              i_open_set,
    input  logic [        WAY_W-1:0]              i_open_way,
    // Set read in P1, held for P2
    input  logic [        SET_W-1:0]              i_rd_set,
    output logic [     NUM_WAYS-1:0]              o_rd_valid,
    output logic [     NUM_WAYS-1:0][EPOCH_W-1:0] o_rd_epoch
);

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  logic [NUM_SETS-1:0][NUM_WAYS-1:0]              valid_r;
  logic [NUM_SETS-1:0][NUM_WAYS-1:0][EPOCH_W-1:0] epoch_r;
  logic [NUM_SETS-1:0][NUM_WAYS-1:0]              valid_nxt;
  logic [NUM_SETS-1:0][NUM_WAYS-1:0][EPOCH_W-1:0] epoch_nxt;
  logic [NUM_WAYS-1:0]                            rd_valid_r;
  logic [NUM_WAYS-1:0][ EPOCH_W-1:0]              rd_epoch_r;

  // The scrub clears every line of its set group whose epoch is not current,
  // and an install sets its line after the clears of the same cycle.
  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        valid_nxt[set][way] = valid_r[set][way];
        epoch_nxt[set][way] = epoch_r[set][way];
        if ((SCRUB_GROUP_W'(set / GROUP_SETS) == i_scrub_group) &&
            (epoch_r[set][way] != i_epoch)) begin
          valid_nxt[set][way] = 1'b0;
        end
        if (i_way_clear[way]) valid_nxt[set][way] = 1'b0;
        if (i_open_valid && (i_open_set == SET_W'(set)) && (i_open_way == WAY_W'(way))) begin
          valid_nxt[set][way] = 1'b1;
          epoch_nxt[set][way] = i_epoch;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    epoch_r <= epoch_nxt;
  end

  // ---------------------------------------------------------------------------
  // Registered read
  // ---------------------------------------------------------------------------
  // The read takes the next state, so P2 sees every write up to the end of P1
  // and needs to forward only the write of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= valid_nxt[i_rd_set];
    end
  end

  always_ff @(posedge i_clk) begin
    rd_epoch_r <= epoch_nxt[i_rd_set];
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_epoch = rd_epoch_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_open_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> !i_way_clear[i_open_way]);

  // A line read as valid at the current epoch was opened since the last
  // epoch change, so no epoch value returns before the scrub has passed it
  logic [ EPOCH_W-1:0]               epoch_last_r;
  logic [NUM_SETS-1:0][NUM_WAYS-1:0] fresh_r;
  logic [   SET_W-1:0]               rd_set_r;
  logic                              read_fresh;

  always_ff @(posedge i_clk) begin
    epoch_last_r <= i_epoch;
    rd_set_r     <= i_rd_set;
    if (!i_rst_n || (i_epoch != epoch_last_r)) fresh_r <= '0;
    if (i_open_valid) fresh_r[i_open_set][i_open_way] <= 1'b1;
  end

  always_comb begin
    read_fresh = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (rd_valid_r[way] && (rd_epoch_r[way] == i_epoch) && !fresh_r[rd_set_r][way])
        read_fresh = 1'b0;
    end
  end

  a_epoch_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_fresh);
`endif

endmodule
