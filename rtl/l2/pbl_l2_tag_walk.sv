// =============================================================================
// pbl_l2_tag_walk.sv
// System acquire walk and token queue
// =============================================================================

module pbl_l2_tag_walk
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int SET_W      = $clog2(SLICE_SETS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Token queue
    input  logic                 i_tok_push,
    input  logic [    SRC_W-1:0] i_tok_src,
    input  logic [   XTXN_W-1:0] i_tok_txn,
    input  logic                 i_tok_pop,
    output logic [    SRC_W-1:0] o_tok_src,
    output logic [   XTXN_W-1:0] o_tok_txn,
    output logic [TOK_CNT_W-1:0] o_tok_count,
    // Issue at T0 and results from T4
    input  logic                 i_issue_walk,
    input  logic                 i_issue_queue,
    input  logic                 i_again,
    input  logic [    SET_W-1:0] i_again_set,
    input  logic                 i_last_done,
    output logic                 o_set_want,
    output logic                 o_answer_want,
    output logic                 o_answer,
    output logic [    SET_W-1:0] o_set,
    output logic                 o_turn
);

  typedef enum logic [1:0] {
    WALK_IDLE   = 2'd0,
    WALK_SETS   = 2'd1,
    WALK_ANSWER = 2'd2
  } walk_state_e;

  walk_state_e                    state_r;
  logic        [       SET_W-1:0] set_r;
  logic                           issued_r;
  logic        [   TOK_CNT_W-1:0] cover_r;
  logic        [   TOK_CNT_W-1:0] answer_issue_r;
  logic        [   TOK_CNT_W-1:0] answer_left_r;
  logic                           turn_r;
  logic        [SRC_W+XTXN_W-1:0] tok_head;
  logic                           tok_empty;
  logic                           tok_full;

  // ---------------------------------------------------------------------------
  // Token queue
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(SRC_W + XTXN_W),
      .DEPTH(TOK_DEPTH)
  ) u_tokq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_tok_push),
      .i_data ({i_tok_src, i_tok_txn}),
      .i_pop  (i_tok_pop),
      .o_data (tok_head),
      .o_empty(tok_empty),
      .o_full (tok_full),
      .o_count(o_tok_count)
  );

  assign o_tok_src = tok_head[XTXN_W+:SRC_W];
  assign o_tok_txn = tok_head[XTXN_W-1:0];

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  // Tokens queued before a walk starts are answered when it ends; later ones
  // wait for the next walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= WALK_IDLE;
      set_r          <= '0;
      issued_r       <= 1'b0;
      cover_r        <= '0;
      answer_issue_r <= '0;
      answer_left_r  <= '0;
      turn_r         <= 1'b0;
    end else begin
      if (i_issue_walk || i_issue_queue) turn_r <= i_issue_queue;
      case (state_r)
        WALK_IDLE: begin
          if (!tok_empty) begin
            state_r  <= WALK_SETS;
            set_r    <= '0;
            issued_r <= 1'b0;
            cover_r  <= o_tok_count;
          end
        end
        WALK_SETS: begin
          if (i_again) begin
            set_r    <= i_again_set;
            issued_r <= 1'b0;
          end else if (i_last_done) begin
            state_r        <= WALK_ANSWER;
            answer_issue_r <= cover_r;
            answer_left_r  <= cover_r;
          end else if (i_issue_walk) begin
            set_r <= set_r + 1'b1;
            if (set_r == SET_W'(SLICE_SETS - 1)) issued_r <= 1'b1;
          end
        end
        default: begin
          if (i_issue_walk) answer_issue_r <= answer_issue_r - 1'b1;
          if (i_tok_pop) begin
            answer_left_r <= answer_left_r - 1'b1;
            if (answer_left_r == TOK_CNT_W'(1)) state_r <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  assign o_set_want    = (state_r == WALK_SETS) && !issued_r;
  assign o_answer_want = (state_r == WALK_ANSWER) && (answer_issue_r != '0);
  assign o_answer      = (state_r == WALK_ANSWER);
  assign o_set         = set_r;
  assign o_turn        = turn_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tok_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_push |-> !tok_full);
  a_tok_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_pop |-> !tok_empty);
  a_pop_only_answering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_pop |-> (state_r == WALK_ANSWER));
  a_again_only_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_again |-> (state_r == WALK_SETS));
`endif

endmodule
