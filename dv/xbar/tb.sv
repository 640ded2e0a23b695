// =============================================================================
// tb.sv
// Self-checking crossbar testbench top
// =============================================================================

module tb;
  import pbl_pkg::*;

  parameter int NUM_SM = 16;
  parameter int NUM_SLICE = 16;
  parameter bit HOST_PORT = 1'b1;

  localparam int NUM_SRC = NUM_SM + (HOST_PORT ? 1 : 0);
  localparam int AGE_LIMIT = 4000;
  localparam int DRAIN_LIMIT = 4000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                         clk;
  logic                                         rst_n;
  longint                                       cycle;

  logic       [   NUM_SRC-1:0]                  src_valid;
  xreq_flit_t [   NUM_SRC-1:0]                  src_flit;
  logic       [   NUM_SRC-1:0]                  src_credit;
  logic       [ NUM_SLICE-1:0][SLICE_LANES-1:0] slice_valid;
  xreq_flit_t [ NUM_SLICE-1:0][SLICE_LANES-1:0] slice_flit;
  logic       [ NUM_SLICE-1:0][   NUM_PART-1:0] slice_credit;
  logic       [ NUM_SLICE-1:0]                  rsp_valid;
  xrsp_flit_t [ NUM_SLICE-1:0]                  rsp_flit;
  logic       [ NUM_SLICE-1:0]                  rsp_ready;
  logic       [   NUM_SRC-1:0]                  dst_valid;
  xrsp_flit_t [   NUM_SRC-1:0]                  dst_flit;
  logic       [   NUM_SRC-1:0]                  dst_ready;
  logic       [NUM_BUCKET-1:0][    SLICE_W-1:0] bucket_slice;
  logic       [    MAX_SM-1:0][     PART_W-1:0] sm_part;
  logic       [    PART_W-1:0]                  host_part;
  logic       [NUM_BUCKET-1:0]                  hold_mask;
  logic                                         drain_req;
  logic       [   SLICE_W-1:0]                  drain_slice;
  logic                                         drain_sent;
  logic                                         release_pulse;
  logic                                         hold_empty;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pbl_xbar #(
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE),
      .HOST_PORT(HOST_PORT)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_src_valid   (src_valid),
      .i_src_flit    (src_flit),
      .o_src_credit  (src_credit),
      .o_slice_valid (slice_valid),
      .o_slice_flit  (slice_flit),
      .i_slice_credit(slice_credit),
      .i_rsp_valid   (rsp_valid),
      .i_rsp_flit    (rsp_flit),
      .o_rsp_ready   (rsp_ready),
      .o_dst_valid   (dst_valid),
      .o_dst_flit    (dst_flit),
      .i_dst_ready   (dst_ready),
      .i_bucket_slice(bucket_slice),
      .i_sm_part     (sm_part),
      .i_host_part   (host_part),
      .i_hold_mask   (hold_mask),
      .i_drain_req   (drain_req),
      .i_drain_slice (drain_slice),
      .o_drain_sent  (drain_sent),
      .i_release     (release_pulse),
      .o_hold_empty  (hold_empty)
  );

  // ===========================================================================
  // Random numbers and closing line
  // ===========================================================================
  longint unsigned rng_state;
  string           test_name;
  bit              test_over;
  bit              rst_seen;
  bit              strict_reset;
  bit              trace_on;
  int              focus_src;
  bit              fill_hold;

  function automatic int unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int range(int low, int high);
    if (high <= low) return low;
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic void test_fail(string why);
    if (test_over) return;
    test_over = 1;
    $display("TEST FAILED %s: %s", test_name, why);
    $finish;
  endfunction

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  typedef struct {
    int         seq;
    bit         token;
    longint     sent;
    xreq_flit_t flit;
  } pending_t;

  typedef struct {
    int     seq;
    longint accepted;
  } rsp_pending_t;

  // sources
  int              credits         [  NUM_SRC];
  int              src_seq         [  NUM_SRC];
  int              src_pct;
  int              token_pct;
  bit              traffic_on;
  longint unsigned line_pool       [        $];
  pending_t        exp_req         [  NUM_SRC] [NUM_SLICE] [$];
  int              sent_total;
  int              delivered_total;

  // held bucket
  int              held_bucket;
  bit              held_tracking;
  pending_t        exp_held        [  NUM_SRC] [        $];
  int              old_slice;
  int              new_slice;
  bit              released;
  int              drain_seen      [  NUM_SRC];
  int              drains_total;
  int              held_sent;
  int              held_moved;

  // slice side
  int              occupancy       [NUM_SLICE] [ NUM_PART];
  int              pop_pct;
  int              served          [NUM_SLICE];

  // responses
  xrsp_flit_t      rsp_fifo        [NUM_SLICE] [        $];
  int              rsp_gen         [NUM_SLICE] [  NUM_SRC];
  rsp_pending_t    exp_rsp         [NUM_SLICE] [  NUM_SRC] [$];
  int              rsp_pct;
  int              dst_ready_pct;
  int              hot_dst;
  int              hot_pct;
  bit              sm_only;
  int              rsp_delivered   [  NUM_SRC];
  int              rsp_from        [NUM_SLICE] [  NUM_SRC];
  int              rsp_total;
  longint          max_rsp_wait;
  longint          max_req_wait;
  longint          window_start;
  int              window_count;
  bit              window_on;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int route(logic [LINE_ADDR_W-1:0] line);
    return int'(bucket_slice[bucket_of(line)]);
  endfunction

  function automatic logic [PART_W-1:0] part_of(int src);
    return (src < NUM_SM) ? sm_part[src] : host_part;
  endfunction

  function automatic int pending_requests();
    int count;
    count = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      count += exp_held[s].size();
      for (int d = 0; d < NUM_SLICE; d++) count += exp_req[s][d].size();
    end
    return count;
  endfunction

  function automatic int held_pending();
    int count;
    count = 0;
    for (int s = 0; s < NUM_SRC; s++) count += exp_held[s].size();
    return count;
  endfunction

  function automatic int pending_responses();
    int count;
    count = 0;
    for (int d = 0; d < NUM_SLICE; d++) begin
      count += rsp_fifo[d].size();
      for (int s = 0; s < NUM_SRC; s++) count += exp_rsp[d][s].size();
    end
    return count;
  endfunction

  function automatic void clear_models();
    for (int s = 0; s < NUM_SRC; s++) begin
      credits[s] = XBAR_IN_DEPTH;
      exp_held[s].delete();
      drain_seen[s] = 0;
      for (int d = 0; d < NUM_SLICE; d++) exp_req[s][d].delete();
    end
    for (int d = 0; d < NUM_SLICE; d++) begin
      rsp_fifo[d].delete();
      for (int p = 0; p < NUM_PART; p++) occupancy[d][p] = 0;
      for (int s = 0; s < NUM_SRC; s++) exp_rsp[d][s].delete();
    end
  endfunction

  // ===========================================================================
  // Sources
  // ===========================================================================
  function automatic xreq_flit_t make_flit(int src, bit token);
    xreq_flit_t      flit;
    longint unsigned line;
    flit = '0;
    line = line_pool[range(0, line_pool.size()-1)];
    if (src == focus_src)
      line[BUCKET_W-1:0] = line[BUCKET_W-1:0] ^ bucket_of(
          line[LINE_ADDR_W-1:0]
      ) ^ BUCKET_W'(held_bucket);
    flit.hdr.txn      = XTXN_W'(src_seq[src]);
    flit.hdr.scope    = scope_e'(range(0, 2));
    flit.hdr.hc       = chance(50);
    flit.data[31:0]   = src_seq[src];
    flit.data[39:32]  = 8'(src);
    flit.data[255:64] = {6{rnd()}};
    if (token) begin
      flit.hdr.kind  = XREQ_TOKEN;
      flit.hdr.token = TOKEN_SYS_ACQ;
      flit.hdr.scope = SCOPE_SYS;
    end else begin
      flit.hdr.kind        = xreq_kind_e'(range(0, 2));
      flit.hdr.line        = line[LINE_ADDR_W-1:0];
      flit.hdr.sector_mask = 4'(range(1, 15));
      flit.hdr.byte_mask   = rnd();
      flit.hdr.amo_op      = amo_op_e'(range(0, 11));
    end
    return flit;
  endfunction

  function automatic void expect_request(int src, xreq_flit_t flit);
    pending_t entry;
    entry.seq   = src_seq[src];
    entry.token = flit.hdr.kind == XREQ_TOKEN;
    entry.flit  = flit;
    entry.sent  = cycle;
    if (trace_on)
      $display(
          "%0d source %0d sends kind %0d number %0d bucket %0d",
          cycle,
          src,
          flit.hdr.kind,
          entry.seq,
          bucket_of(
              flit.hdr.line
          )
      );
    if (entry.token) begin
      for (int d = 0; d < NUM_SLICE; d++) exp_req[src][d].push_back(entry);
    end else if (held_tracking && int'(bucket_of(flit.hdr.line)) == held_bucket) begin
      exp_held[src].push_back(entry);
      held_sent++;
    end else begin
      exp_req[src][route(flit.hdr.line)].push_back(entry);
    end
  endfunction

  // Every field but src, part and bucket passes unchanged; a token carries
  // no payload
  function automatic void check_fields(int slice, pending_t head, xreq_flit_t flit);
    xreq_flit_t sent;
    xreq_flit_t seen;
    sent            = head.flit;
    seen            = flit;
    sent.hdr.src    = '0;
    sent.hdr.part   = '0;
    sent.hdr.bucket = '0;
    seen.hdr.src    = '0;
    seen.hdr.part   = '0;
    seen.hdr.bucket = '0;
    if (head.token) begin
      sent.data = '0;
      seen.data = '0;
    end
    if (seen != sent)
      test_fail(
          $sformatf(
          "flit %0d of source %0d changed on its way to slice %0d", head.seq, flit.hdr.src, slice));
  endfunction

  // ===========================================================================
  // Slice side: request arrival
  // ===========================================================================
  function automatic void check_arrival(int slice, xreq_flit_t flit);
    int       src;
    int       part;
    pending_t head;
    src  = int'(flit.hdr.src);
    part = int'(flit.hdr.part);
    if (src >= NUM_SRC) test_fail($sformatf("slice %0d got a flit with source %0d", slice, src));
    if (flit.hdr.part != part_of(src))
      test_fail($sformatf(
                "flit from source %0d carries partition %0d, expected %0d",
                src,
                flit.hdr.part,
                part_of(
                    src
                )
                ));
    occupancy[slice][part]++;
    if (occupancy[slice][part] > PARTQ_DEPTH)
      test_fail($sformatf(
                "slice %0d partition %0d queue overrun: %0d flits without credits",
                slice,
                part,
                occupancy[slice][part]
                ));

    // crossbar drain tokens
    if (flit.hdr.kind == XREQ_TOKEN && flit.hdr.token == TOKEN_DRAIN) begin
      if (held_bucket < 0)
        test_fail($sformatf("drain token from source %0d outside a migration", src));
      if (slice != int'(drain_slice))
        test_fail($sformatf(
                  "drain token from source %0d reached slice %0d, drain slice %0d",
                  src,
                  slice,
                  drain_slice
                  ));
      drain_seen[src]++;
      if (drain_seen[src] > 1) test_fail($sformatf("second drain token from source %0d", src));
      drains_total++;
      return;
    end

    if (flit.hdr.kind != XREQ_TOKEN && flit.hdr.bucket != bucket_of(flit.hdr.line))
      test_fail($sformatf(
                "flit from source %0d: bucket %0d, line hashes to %0d",
                src,
                flit.hdr.bucket,
                bucket_of(
                    flit.hdr.line
                )
                ));

    // held bucket
    if (trace_on)
      $display(
          "%0d slice %0d got kind %0d number %0d from source %0d bucket %0d",
          cycle,
          slice,
          flit.hdr.kind,
          flit.data[31:0],
          src,
          flit.hdr.bucket
      );
    if (flit.hdr.kind != XREQ_TOKEN && held_bucket >= 0 && int'(flit.hdr.bucket) == held_bucket &&
        !(exp_held[src].size() != 0 && exp_held[src][0].seq == int'(flit.data[31:0])) &&
        !(exp_req[src][slice].size() != 0 && exp_req[src][slice][0].seq == int'(flit.data[31:0])))
      test_fail($sformatf(
                "flit %0d of moved bucket %0d from source %0d reached slice %0d out of order (next held %0d, next to this slice %0d)",
                flit.data[31:0],
                held_bucket,
                src,
                slice,
                exp_held[src].size() != 0 ? exp_held[src][0].seq : -1,
                exp_req[src][slice].size() != 0 ? exp_req[src][slice][0].seq : -1
                ));
    if (flit.hdr.kind != XREQ_TOKEN && held_bucket >= 0 &&
        int'(flit.hdr.bucket) == held_bucket && exp_held[src].size() != 0 &&
        exp_held[src][0].seq == int'(flit.data[31:0])) begin
      head = exp_held[src].pop_front();
      check_fields(slice, head, flit);
      if (slice == old_slice) begin
        if (drain_seen[src] != 0 || released)
          test_fail($sformatf(
                    "held flit %0d of source %0d reached the old slice after its drain token",
                    head.seq,
                    src
                    ));
      end else if (slice == new_slice) begin
        held_moved++;
        if (!released)
          test_fail(
              $sformatf(
              "held flit %0d of source %0d reached the new slice before release", head.seq, src));
      end else begin
        test_fail($sformatf("held flit %0d of source %0d reached slice %0d", head.seq, src, slice));
      end
      if (cycle - head.sent > max_req_wait) max_req_wait = cycle - head.sent;
      delivered_total++;
      return;
    end

    // ordered stream of this source to this slice
    if (exp_req[src][slice].size() == 0)
      test_fail($sformatf(
                "slice %0d got kind %0d txn %0d from source %0d, nothing expected",
                slice,
                flit.hdr.kind,
                flit.hdr.txn,
                src
                ));
    head = exp_req[src][slice].pop_front();
    if (head.token) begin
      if (flit.hdr.kind != XREQ_TOKEN || flit.hdr.txn != XTXN_W'(head.seq) ||
          flit.hdr.token != TOKEN_SYS_ACQ)
        test_fail($sformatf(
                  "slice %0d from source %0d: expected token %0d, got kind %0d txn %0d",
                  slice,
                  src,
                  head.seq,
                  flit.hdr.kind,
                  flit.hdr.txn
                  ));
    end else if (flit.hdr.kind == XREQ_TOKEN || int'(flit.data[31:0]) != head.seq ||
                 int'(flit.data[39:32]) != src) begin
      test_fail($sformatf(
                "slice %0d from source %0d: expected flit %0d, got kind %0d number %0d",
                slice,
                src,
                head.seq,
                flit.hdr.kind,
                flit.data[31:0]
                ));
    end
    check_fields(slice, head, flit);
    if (cycle - head.sent > max_req_wait) max_req_wait = cycle - head.sent;
    delivered_total++;
  endfunction

  // ===========================================================================
  // Responses
  // ===========================================================================
  function automatic void make_response(int slice);
    xrsp_flit_t flit;
    int         dst;
    int         limit;
    limit = sm_only ? NUM_SM - 1 : NUM_SRC - 1;
    dst   = (hot_dst >= 0 && chance(hot_pct)) ? hot_dst : range(0, limit);
    flit  = '0;
    flit.hdr.kind   = xrsp_kind_e'(range(0, 3));
    flit.hdr.dst    = SRC_W'(dst);
    flit.hdr.slice  = SLICE_W'(slice);
    flit.hdr.txn    = XTXN_W'(rnd());
    flit.hdr.sector = 2'(rnd());
    flit.data[31:0] = rsp_gen[slice][dst];
    flit.data[39:32] = 8'(slice);
    flit.data[255:64] = {6{rnd()}};
    rsp_gen[slice][dst]++;
    rsp_fifo[slice].push_back(flit);
  endfunction

  function automatic void check_response(int dst, xrsp_flit_t flit);
    int           slice;
    rsp_pending_t head;
    slice = int'(flit.data[39:32]);
    if (int'(flit.hdr.dst) != dst)
      test_fail($sformatf("response for destination %0d left on port %0d", flit.hdr.dst, dst));
    if (slice >= NUM_SLICE || exp_rsp[slice][dst].size() == 0)
      test_fail($sformatf("port %0d got a response from slice %0d that was not sent", dst, slice));
    head = exp_rsp[slice][dst].pop_front();
    if (int'(flit.data[31:0]) != head.seq)
      test_fail($sformatf(
                "port %0d from slice %0d: response %0d, expected %0d",
                dst,
                slice,
                flit.data[31:0],
                head.seq
                ));
    if (cycle - head.accepted > max_rsp_wait) max_rsp_wait = cycle - head.accepted;
    rsp_delivered[dst]++;
    rsp_from[slice][dst]++;
    rsp_total++;
    if (window_on && dst < NUM_SM) window_count++;
  endfunction

  // ===========================================================================
  // Cycle behaviour
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // Readies and credits are low in every cycle of a reset. The valids are
      // registered, so they are checked from the second cycle on.
      if (rsp_ready != '0 || src_credit != '0)
        test_fail($sformatf("o_rsp_ready %b o_src_credit %b in reset", rsp_ready, src_credit));
      if (rst_seen && (slice_valid != '0 || dst_valid != '0))
        test_fail($sformatf(
                  "crossbar port active in reset: slice valid %0d dst valid %b",
                  slice_valid != '0,
                  dst_valid
                  ));
      rst_seen = 1;
      clear_models();
      src_valid    <= '0;
      slice_credit <= '0;
      rsp_valid    <= '0;
    end else begin
      if (rst_seen && strict_reset && rsp_ready != '0)
        test_fail($sformatf("o_rsp_ready %b in the first cycle after reset", rsp_ready));
      rst_seen = 0;

      // credits back to sources
      for (int s = 0; s < NUM_SRC; s++)
      if (src_credit[s]) begin
        credits[s]++;
        if (credits[s] > XBAR_IN_DEPTH)
          test_fail($sformatf("source %0d got more than %0d credits back", s, XBAR_IN_DEPTH));
      end

      // slice arrivals, lane 0 first
      for (int d = 0; d < NUM_SLICE; d++)
      for (int l = 0; l < SLICE_LANES; l++)
      if (slice_valid[d][l]) check_arrival(d, slice_flit[d][l]);

      // slice pops, one per partition per cycle
      for (int d = 0; d < NUM_SLICE; d++)
      for (int p = 0; p < NUM_PART; p++) begin
        slice_credit[d][p] <= 1'b0;
        if (occupancy[d][p] != 0 && chance(pop_pct)) begin
          occupancy[d][p]--;
          slice_credit[d][p] <= 1'b1;
          served[d]++;
        end
      end

      // response handshakes into the crossbar
      for (int d = 0; d < NUM_SLICE; d++)
      if (rsp_valid[d] && rsp_ready[d]) begin
        rsp_pending_t entry;
        xrsp_flit_t   flit;
        flit           = rsp_fifo[d].pop_front();
        entry.seq      = int'(flit.data[31:0]);
        entry.accepted = cycle;
        exp_rsp[d][int'(flit.hdr.dst)].push_back(entry);
      end

      // responses out of the crossbar
      for (int s = 0; s < NUM_SRC; s++)
      if (dst_valid[s] && dst_ready[s]) check_response(s, dst_flit[s]);

      // new responses and presentation
      for (int d = 0; d < NUM_SLICE; d++) begin
        if (traffic_on && rsp_fifo[d].size() < 4 && chance(rsp_pct)) make_response(d);
        rsp_valid[d] <= rsp_fifo[d].size() != 0;
        rsp_flit[d]  <= rsp_fifo[d].size() != 0 ? rsp_fifo[d][0] : '0;
      end
      for (int s = 0; s < NUM_SRC; s++) dst_ready[s] <= chance(dst_ready_pct);

      // new requests
      for (int s = 0; s < NUM_SRC; s++) begin
        bit         token;
        xreq_flit_t flit;
        src_valid[s] <= 1'b0;
        if (traffic_on && credits[s] > 0 && chance(src_pct)) begin
          token = (s < NUM_SM) && chance(token_pct);
          flit  = make_flit(s, token);
          expect_request(s, flit);
          credits[s]--;
          src_seq[s]++;
          sent_total++;
          src_valid[s] <= 1'b1;
          src_flit[s]  <= flit;
        end
      end

      // starvation watch
      if (cycle % 128 == 0) begin
        for (int s = 0; s < NUM_SRC; s++)
        for (int d = 0; d < NUM_SLICE; d++)
        if (exp_req[s][d].size() != 0 && cycle - exp_req[s][d][0].sent > AGE_LIMIT &&
                held_bucket < 0)
          test_fail($sformatf(
                    "flit %0d of source %0d to slice %0d waited over %0d cycles",
                    exp_req[s][d][0].seq,
                    s,
                    d,
                    AGE_LIMIT
                    ));
        for (int d = 0; d < NUM_SLICE; d++)
        for (int s = 0; s < NUM_SRC; s++)
        if (exp_rsp[d][s].size() != 0 && cycle - exp_rsp[d][s][0].accepted > AGE_LIMIT)
          test_fail($sformatf(
                    "response from slice %0d to port %0d waited over %0d cycles", d, s, AGE_LIMIT));
      end
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut(int count);
    step();
    rst_n = 1'b0;
    step(count);
    rst_n = 1'b1;
    step(2);
  endtask

  task automatic drain(int limit = DRAIN_LIMIT);
    int waited;
    traffic_on = 0;
    waited     = 0;
    while (pending_requests() != 0 || pending_responses() != 0) begin
      step();
      if (++waited > limit)
        test_fail($sformatf(
                  "crossbar did not drain: %0d requests and %0d responses outstanding",
                  pending_requests(),
                  pending_responses()
                  ));
    end
    step(4);
    for (int s = 0; s < NUM_SRC; s++)
      if (credits[s] != XBAR_IN_DEPTH)
        test_fail($sformatf(
                  "source %0d holds %0d of %0d credits after draining", s, credits[s], XBAR_IN_DEPTH
                  ));
  endtask

  task automatic run(int count);
    traffic_on = 1;
    step(count);
  endtask

  function automatic void randomize_table();
    for (int b = 0; b < NUM_BUCKET; b++) bucket_slice[b] = SLICE_W'(range(0, NUM_SLICE - 1));
  endfunction

  // Hold one bucket, drain it from the old slice, move it and release
  task automatic migrate();
    int waited;
    int drains_before;
    held_bucket   = range(0, NUM_BUCKET - 1);
    held_tracking = 1;
    old_slice   = int'(bucket_slice[held_bucket]);
    new_slice   = (old_slice + range(1, NUM_SLICE - 1)) % NUM_SLICE;
    released    = 0;
    for (int s = 0; s < NUM_SRC; s++) drain_seen[s] = 0;
    step(range(5, 40));
    hold_mask[held_bucket] = 1'b1;
    if (trace_on) $display("%0d hold bucket %0d, old slice %0d", cycle, held_bucket, old_slice);
    // one source sends only to the held bucket, so its hold queue fills
    // before the drain request
    if (fill_hold) focus_src = range(0, NUM_SRC - 1);
    step(range(20, 200));
    focus_src     = -1;

    drains_before = drains_total;
    drain_slice   = SLICE_W'(old_slice);
    drain_req     = 1'b1;
    if (trace_on) $display("%0d drain request", cycle);
    step();
    drain_req = 1'b0;
    waited    = 0;
    while (!drain_sent) begin
      step();
      if (++waited > DRAIN_LIMIT) test_fail("o_drain_sent never rose after a drain request");
    end
    waited = 0;
    while (drains_total != drains_before + NUM_SRC) begin
      step();
      if (++waited > DRAIN_LIMIT)
        test_fail($sformatf(
                  "drain tokens reached the old slice from %0d of %0d sources",
                  drains_total - drains_before,
                  NUM_SRC
                  ));
    end
    step(range(10, 100));

    bucket_slice[held_bucket] = SLICE_W'(new_slice);
    hold_mask[held_bucket]    = 1'b0;
    released                  = 1;
    release_pulse             = 1'b1;
    if (trace_on) $display("%0d release to slice %0d", cycle, new_slice);
    step();
    release_pulse = 1'b0;
    waited        = 0;
    while (!hold_empty) begin
      step();
      if (++waited > DRAIN_LIMIT) test_fail("o_hold_empty never rose after release");
    end
    step(range(50, 200));

    // later flits of the bucket follow the new table; tracked ones must still arrive
    held_tracking = 0;
    waited        = 0;
    while (held_pending() != 0) begin
      step();
      if (++waited > DRAIN_LIMIT)
        test_fail($sformatf("%0d held flits never arrived after release", held_pending()));
    end
    held_bucket = -1;
  endtask

  function automatic void report();
    int    low;
    int    high;
    string text;
    low  = 1 << 30;
    high = 0;
    text = "";
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rsp_delivered[s] < low) low = rsp_delivered[s];
      if (rsp_delivered[s] > high) high = rsp_delivered[s];
    end
    $display("requests: %0d sent, %0d delivered, longest wait %0d cycles, drain tokens %0d",
             sent_total, delivered_total, max_req_wait, drains_total);
    $display("responses: %0d delivered, per port %0d..%0d, longest wait %0d cycles", rsp_total,
             low, high, max_rsp_wait);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_random(int count, int table_changes, int resets);
    for (int piece = 0; piece <= table_changes + resets; piece++) begin
      run(count);
      if (piece < table_changes) begin
        drain();
        randomize_table();
        step(2);
      end else if (piece < table_changes + resets) begin
        traffic_on = 0;
        step(range(0, 3));
        reset_dut(range(1, 8));
      end
    end
    drain();
  endtask

  // Response fraction with every slice busy and every port ready
  task automatic test_uniform();
    real fraction;
    int  window;
    window        = 4000;
    sm_only       = 1;
    src_pct       = 0;
    rsp_pct       = 100;
    dst_ready_pct = 100;
    run(500);
    window_count = 0;
    window_on    = 1;
    step(window);
    window_on = 0;
    fraction  = real'(window_count) / real'(window * (NUM_SM < NUM_SLICE ? NUM_SM : NUM_SLICE));
    $display("uniform responses: %0d flits in %0d cycles, %.1f%% of %0d x 32 B/clk", window_count,
             window, 100.0 * fraction, NUM_SM < NUM_SLICE ? NUM_SM : NUM_SLICE);
    drain();
    if (fraction < 0.85)
      test_fail($sformatf("uniform response fraction %.3f below 0.85", fraction));
  endtask

  // One hot destination; the others must keep flowing and the hot one must
  // serve every slice
  task automatic test_hot();
    int low;
    int high;
    hot_dst       = range(0, NUM_SRC - 1);
    hot_pct       = 50;
    rsp_pct       = 100;
    dst_ready_pct = 90;
    src_pct       = 20;
    run(6000);
    drain();
    low  = 1 << 30;
    high = 0;
    for (int d = 0; d < NUM_SLICE; d++) begin
      if (rsp_from[d][hot_dst] < low) low = rsp_from[d][hot_dst];
      if (rsp_from[d][hot_dst] > high) high = rsp_from[d][hot_dst];
    end
    $display("hot port %0d: per slice %0d..%0d flits", hot_dst, low, high);
    if (low * 2 < high) test_fail("hot port served the slices unevenly");
    for (int s = 0; s < NUM_SRC; s++)
      if (s != hot_dst && rsp_delivered[s] == 0)
        test_fail($sformatf("port %0d starved beside the hot port", s));
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic string base_kind(string name);
    int cut;
    cut = -1;
    for (int i = name.len() - 1; i > 0; i--) begin
      if (name[i] == "_") begin
        cut = i;
        break;
      end
      if (name[i] < "0" || name[i] > "9") break;
    end
    return (cut > 0) ? name.substr(0, cut - 1) : name;
  endfunction

  initial begin
    string kind;
    longint value;
    longint unsigned base;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand_basic";
    kind      = base_kind(test_name);
    test_over = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15;
    if ($value$plusargs("seed=%d", value)) rng_state ^= longint'(value) * 64'hD6E8_FEB8_6659_FD93;
    foreach (test_name[i]) rng_state = rng_state * 31 + longint'(test_name[i]);
    if (rng_state == 0) rng_state = 1;

    rst_n         = 1'b0;
    rst_seen      = 0;
    strict_reset  = kind == "reset_ready";
    trace_on      = $test$plusargs("trace");
    focus_src     = -1;
    fill_hold     = kind == "drain_hold_full";
    cycle         = 0;
    src_valid     = '0;
    src_flit      = '0;
    slice_credit  = '0;
    rsp_valid     = '0;
    rsp_flit      = '0;
    dst_ready     = '1;
    hold_mask     = '0;
    drain_req     = 1'b0;
    drain_slice   = '0;
    release_pulse = 1'b0;
    host_part     = PART_W'(range(0, NUM_PART - 1));
    for (int s = 0; s < MAX_SM; s++) sm_part[s] = PART_W'(range(0, NUM_PART - 1));
    for (int b = 0; b < NUM_BUCKET; b++) bucket_slice[b] = SLICE_W'(b % NUM_SLICE);
    for (int s = 0; s < NUM_SRC; s++) src_seq[s] = 0;
    for (int d = 0; d < NUM_SLICE; d++) begin
      served[d] = 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        rsp_gen[d][s]  = 0;
        rsp_from[d][s] = 0;
      end
    end
    for (int s = 0; s < NUM_SRC; s++) rsp_delivered[s] = 0;
    base = 64'(rnd()) << 8;
    for (int i = 0; i < 256; i++) line_pool.push_back(base + 64'(rnd()));
    held_bucket     = -1;
    held_tracking   = 0;
    released        = 0;
    drains_total    = 0;
    held_sent       = 0;
    held_moved      = 0;
    sent_total      = 0;
    delivered_total = 0;
    rsp_total       = 0;
    max_rsp_wait    = 0;
    max_req_wait    = 0;
    window_on       = 0;
    traffic_on      = 0;
    src_pct         = 60;
    token_pct       = 3;
    pop_pct         = 60;
    rsp_pct         = 60;
    dst_ready_pct   = 70;
    hot_dst         = -1;
    hot_pct         = 0;
    sm_only         = 0;
    clear_models();
    reset_dut(8);

    case (kind)
      "rand_basic":                test_random(3000, 0, 0);
      "rand_slow": begin
        pop_pct       = 15;
        dst_ready_pct = 30;
        test_random(4000, 0, 0);
      end
      "rand_fast": begin
        src_pct       = 100;
        pop_pct       = 100;
        rsp_pct       = 100;
        dst_ready_pct = 100;
        test_random(3000, 0, 0);
      end
      "table_change":              test_random(1500, 4, 0);
      "rand_reset", "reset_ready": test_random(1500, 0, 3);
      "tokens": begin
        token_pct = 30;
        test_random(3000, 0, 0);
      end
      "migrate", "drain_hold_full": begin
        traffic_on = 1;
        for (int i = 0; i < 3; i++) migrate();
        drain();
        $display("moved bucket flits: %0d sent while tracked, %0d delivered to the new slice",
                 held_sent, held_moved);
        if (held_moved == 0) test_fail("no flit of a moved bucket reached its new slice");
      end
      "uniform":                   test_uniform();
      "hot_port":                  test_hot();
      default:                     test_fail($sformatf("unknown test %s", kind));
    endcase
    report();
    if (delivered_total == 0 && rsp_total == 0) test_fail("nothing was delivered");
    test_over = 1;
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
