// =============================================================================
// pbl_ref_model.sv
// Scoped memory model: legal load values per byte
// =============================================================================

package pbl_ref_model;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Write history
  // ---------------------------------------------------------------------------
  // Writes are appended in the order each agent issues them (an SM in
  // acceptance order, the host in AW order and beat order), so a lower index
  // of the same agent is an earlier write in that agent's order.
  typedef struct {
    int                    gid;
    int                    sm;
    longint                base;
    longint                t_accept;
    longint                t_ack;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     data;
    int                    release_idx;
    bit                    value_open;
  } write_t;

  write_t writes[$];
  int store_write[int];

  // ---------------------------------------------------------------------------
  // History of one byte
  // ---------------------------------------------------------------------------
  // Every lookup by address is one search of a large map, so the history
  // is kept per line and reached with one search per line. Lists are
  // write indices in their agent's order.
  class warp_history;
    int order[$];
  endclass

  // One agent's writes with the running maximum of their acknowledge
  // times, its acknowledgements in time order with the latest write
  // acknowledged so far, and its warps' writes by gid
  class agent_history;
    int          order     [$];
    longint      ack_max   [$];
    longint      acked_time[$];
    int          acked_last[$];
    warp_history warp[int];
  endclass

  // Every write, each agent's, the agents that wrote in ascending order,
  // and per reading warp and agent the latest write read
  class byte_history;
    int           order               [        $];
    agent_history agent               [NUM_AGENT];
    int           writers             [        $];
    int           seen_last[int][int];
  endclass

  class line_history;
    byte_history byte_at[LINE_BYTES];
  endclass

  line_history lines[longint];

  // Floor of a load for one byte: the latest accept time of any write the
  // load must not precede, and per agent the latest such write
  typedef struct {
    longint any_accept;
    int     agent_last[NUM_AGENT];
    bit     empty;
  } floor_t;

  floor_t load_floor[int][int];

  // ---------------------------------------------------------------------------
  // Happens-before state per warp (gid = sm * NUM_WARP + warp)
  // ---------------------------------------------------------------------------
  longint warp_vc[int][int];
  int warp_last_rel[int];
  longint warp_fence_accept[int];
  longint warp_sys_acq[int];
  longint warp_rel_cover[int];

  // Entries that raised a warp's latest seen write of a byte, in the order
  // the warp learnt them
  int seen_log[int][$];

  // Releases behind the writes a warp has read, directly or through a
  // merged release, with their log; those still to merge; and how far each
  // other warp's logs have been merged
  bit rel_learnt[int][int];
  int rel_log[int][$];
  bit rel_pending[int][int];
  int keys_merged[int][int];
  int rels_merged[int][int];

  longint rel_vc[int][int];
  int rel_gid[int];
  int rel_key_len[int];
  int rel_rel_len[int];
  scope_e rel_scope[int];
  int rel_sm[int];
  int num_rel;

  longint loads_checked;
  longint bytes_checked;
  longint bytes_unique;

  function automatic int gid_of(int sm, logic [WARP_W-1:0] warp);
    return sm * NUM_WARP + int'(warp);
  endfunction

  function automatic int agent_of_gid(int gid);
    return gid / NUM_WARP;
  endfunction

  // The host is reached by system scope only
  function automatic bit scopes_meet(scope_e scope_a, int sm_a, scope_e scope_b, int sm_b);
    if (sm_a == HOST_SM || sm_b == HOST_SM) return scope_a == SCOPE_SYS && scope_b == SCOPE_SYS;
    if (scope_a == SCOPE_CTA || scope_b == SCOPE_CTA) return sm_a == sm_b;
    return 1;
  endfunction

  function automatic byte unsigned write_byte(int widx, longint addr);
    int offset;
    offset = int'(addr & 64'h7f);
    return writes[widx].data[offset*8+:8];
  endfunction

  function automatic longint min_time(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // Known coherence order: acknowledged before the other was accepted, or
  // earlier in the order of one agent. Every agent keeps same-address
  // order, the host by AW acceptance whatever the AXI ID.
  function automatic bit co_before_floor(int widx, floor_t floor);
    if (floor.empty) return 0;
    if (writes[widx].t_ack < floor.any_accept) return 1;
    return widx < floor.agent_last[writes[widx].sm];
  endfunction

  // In variant I the L2 keeps host-coherent lines without snooping, so a
  // host write reaches an SM load only through a SYS acquire accepted after
  // it; in D the host writes through L2 like any agent
  // A host read must see an SM's write only once a GPU or SYS release of
  // the writing warp has completed after it
  function automatic bit ack_visible(write_t wr, int gid, int sm, scope_e scope, longint now);
    if (wr.t_ack >= now) return 0;
    if (sm == HOST_SM && wr.sm != HOST_SM)
      return warp_rel_cover.exists(wr.gid) && wr.t_accept < warp_rel_cover[wr.gid];
    if (variant_i && wr.sm == HOST_SM && sm != HOST_SM)
      return warp_sys_acq.exists(gid) && wr.t_ack < warp_sys_acq[gid];
    return scope != SCOPE_CTA || wr.sm == sm;
  endfunction

  // ---------------------------------------------------------------------------
  // History index
  // ---------------------------------------------------------------------------
  function automatic line_history find_line(longint addr);
    longint key;
    key = addr >> LINE_OFF_W;
    if (!lines.exists(key)) return null;
    return lines[key];
  endfunction

  function automatic byte_history find_byte(longint addr);
    line_history line;
    line = find_line(addr);
    if (line == null) return null;
    return line.byte_at[int'(addr&(LINE_BYTES-1))];
  endfunction

  function automatic line_history make_line(longint addr);
    longint key;
    key = addr >> LINE_OFF_W;
    if (!lines.exists(key)) lines[key] = new();
    return lines[key];
  endfunction

  // Position of a write in its agent's list for one byte
  function automatic int agent_pos(agent_history history, int widx);
    int low;
    int high;
    low  = 0;
    high = history.order.size();
    while (low < high) begin
      int mid;
      mid = (low + high) / 2;
      if (history.order[mid] < widx) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  // Running maximum of acknowledge times from one position on
  function automatic void redo_ack_max(agent_history history, int from);
    longint prior;
    prior = (from > 0) ? history.ack_max[from-1] : -1;
    for (int k = from; k < history.order.size(); k++) begin
      longint value;
      value = writes[history.order[k]].t_ack;
      if (value < prior) value = prior;
      if (k > from && history.ack_max[k] == value) break;
      history.ack_max[k] = value;
      prior = value;
    end
  endfunction

  function automatic void note_ack(int widx, longint t_ack);
    line_history line;
    int          agent;
    writes[widx].t_ack = t_ack;
    line = find_line(writes[widx].base);
    agent = writes[widx].sm;
    for (int i = 0; i < LINE_BYTES; i++) begin
      agent_history history;
      int           pos;
      if (!writes[widx].mask[i]) continue;
      history = line.byte_at[i].agent[agent];
      pos     = agent_pos(history, widx);
      if (pos < history.order.size() && history.order[pos] == widx) redo_ack_max(history, pos);

      // Acknowledgements arrive in time order, so the insert is at the end
      pos = history.acked_time.size();
      while (pos > 0 && history.acked_time[pos-1] > t_ack) pos--;
      history.acked_time.insert(pos, t_ack);
      history.acked_last.insert(pos, widx);
      for (int k = (pos > 0) ? pos : 1; k < history.acked_last.size(); k++) begin
        if (history.acked_last[k] < history.acked_last[k-1])
          history.acked_last[k] = history.acked_last[k-1];
      end
    end
  endfunction

  // Latest write of one agent acknowledged before limit, or -1
  function automatic int acked_before(agent_history history, longint limit);
    int low;
    int high;
    if (history == null) return -1;
    low  = 0;
    high = history.acked_time.size();
    while (low < high) begin
      int mid;
      mid = (low + high) / 2;
      if (history.acked_time[mid] < limit) low = mid + 1;
      else high = mid;
    end
    return (low == 0) ? -1 : history.acked_last[low-1];
  endfunction

  // Number of writes of one warp to a byte accepted before limit
  function automatic int warp_count_before(warp_history history, longint limit);
    int low;
    int high;
    if (history == null) return 0;
    low  = 0;
    high = history.order.size();
    while (low < high) begin
      int mid;
      mid = (low + high) / 2;
      if (writes[history.order[mid]].t_accept < limit) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  function automatic warp_history find_warp(byte_history history, int gid);
    agent_history agent;
    agent = history.agent[agent_of_gid(gid)];
    if (agent == null || !agent.warp.exists(gid)) return null;
    return agent.warp[gid];
  endfunction

  // Latest write of one warp accepted before limit, or -1
  function automatic int warp_last_before(warp_history history, longint limit);
    int count;
    count = warp_count_before(history, limit);
    return (count == 0) ? -1 : history.order[count-1];
  endfunction

  // Latest write of one warp accepted before limit and acknowledged
  // before now, or -1
  function automatic int warp_last_acked(warp_history history, longint limit, longint now);
    for (int k = warp_count_before(history, limit) - 1; k >= 0; k--) begin
      if (writes[history.order[k]].t_ack < now) return history.order[k];
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Floor at acceptance
  // ---------------------------------------------------------------------------
  function automatic void floor_add(inout floor_t floor, input int widx);
    if (widx < 0) return;
    floor.empty = 0;
    if (writes[widx].t_accept > floor.any_accept) floor.any_accept = writes[widx].t_accept;
    if (widx > floor.agent_last[writes[widx].sm]) floor.agent_last[writes[widx].sm] = widx;
  endfunction

  // Each rule keeps only the latest write per agent that it makes visible,
  // because an earlier write of the same agent adds nothing to the floor
  function automatic floor_t floor_of(int gid, int sm, scope_e scope, byte_history history,
                                      longint now);
    floor_t floor;
    bit     released;
    bit     acquired;
    longint sys_acq;
    floor.empty      = 1;
    floor.any_accept = -1;
    foreach (floor.agent_last[a]) floor.agent_last[a] = -1;
    if (history == null) return floor;

    // Own warp; AXI orders a host read after a host write only through the B
    if (sm != HOST_SM) floor_add(floor, warp_last_before(find_warp(history, gid), now));

    // Read by the warp
    if (history.seen_last.exists(gid)) begin
      foreach (history.seen_last[gid][x]) begin
        if (writes[history.seen_last[gid][x]].t_accept < now)
          floor_add(floor, history.seen_last[gid][x]);
      end
    end

    released = warp_vc.exists(gid);
    acquired = warp_sys_acq.exists(gid);
    sys_acq  = acquired ? warp_sys_acq[gid] : 0;
    foreach (history.writers[n]) begin
      agent_history agent;
      int           x;
      x     = history.writers[n];
      agent = history.agent[x];

      // Released to the warp
      if (released) begin
        foreach (agent.warp[w]) begin
          if (warp_vc[gid].exists(w))
            floor_add(floor, warp_last_before(agent.warp[w], min_time(warp_vc[gid][w], now)));
        end
      end

      // Acknowledged and visible to this load
      if (agent.acked_time.size() != 0) begin
        if (sm == HOST_SM && x != HOST_SM) begin
        end else if (variant_i && sm != HOST_SM && x == HOST_SM) begin
          if (acquired) floor_add(floor, acked_before(agent, min_time(now, sys_acq)));
        end else if (scope != SCOPE_CTA || x == sm) begin
          floor_add(floor, acked_before(agent, now));
        end
      end

      // Released by a GPU or SYS fence of the writing warp, for the host
      if (sm == HOST_SM && x != HOST_SM) begin
        foreach (agent.warp[w]) begin
          if (!warp_rel_cover.exists(w)) continue;
          floor_add(floor, warp_last_acked(agent.warp[w], min_time(warp_rel_cover[w], now), now));
        end
      end
    end
    return floor;
  endfunction

  // ---------------------------------------------------------------------------
  // Legal value check for one byte
  // ---------------------------------------------------------------------------
  // First position in an agent's list that the floor leaves legal: at or
  // after the agent's latest must-see write, and past the prefix that was
  // wholly acknowledged before the floor's latest accept
  function automatic int first_candidate(agent_history history, int agent, floor_t floor);
    int low;
    int high;
    int first;
    if (floor.empty) return 0;
    first = (floor.agent_last[agent] >= 0) ? agent_pos(history, floor.agent_last[agent]) : 0;
    low   = first;
    high  = history.order.size();
    while (low < high) begin
      int mid;
      mid = (low + high) / 2;
      if (history.ack_max[mid] < floor.any_accept) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  // Returns 1 when legal; the index of the only matching write goes to
  // match_idx, or -1 when none or several match
  function automatic bit byte_legal(byte_history history, longint addr, byte unsigned value,
                                    floor_t floor, longint t_resp, output int match_idx);
    int match_count;
    bit legal;
    int offset;
    legal       = floor.empty && value == mem_default(addr);
    match_count = 0;
    match_idx   = -1;
    offset      = int'(addr & (LINE_BYTES - 1));
    if (history != null) begin
      foreach (history.writers[n]) begin
        agent_history candidates;
        int           agent;
        agent      = history.writers[n];
        candidates = history.agent[agent];
        for (
            int k = first_candidate(candidates, agent, floor); k < candidates.order.size(); k++
        ) begin
          int widx;
          widx = candidates.order[k];
          if (writes[widx].t_accept >= t_resp || co_before_floor(widx, floor)) continue;
          if (writes[widx].value_open) begin
            legal = 1;
            continue;
          end
          if (writes[widx].data[offset*8+:8] == value) begin
            legal = 1;
            match_count++;
            match_idx = widx;
          end
        end
      end
    end
    if (match_count != 1) match_idx = -1;
    return legal;
  endfunction

  // The legal set as text, for a failure report
  function automatic string legal_set_text(longint addr, floor_t floor, longint t_resp);
    byte_history history;
    string       text;
    text    = floor.empty ? $sformatf("init %02x", mem_default(addr)) : "";
    history = find_byte(addr);
    if (history == null) return text;
    foreach (history.order[k]) begin
      int widx;
      widx = history.order[k];
      if (writes[widx].t_accept >= t_resp || co_before_floor(widx, floor)) continue;
      if (writes[widx].value_open) text = {text, " any(atomic)"};
      else text = {text, $sformatf(" w%0d:%02x", widx, write_byte(widx, addr))};
    end
    return text;
  endfunction
  // ---------------------------------------------------------------------------
  // Hooks called by the SM models
  // ---------------------------------------------------------------------------
  function automatic logic [LINE_BYTES-1:0] atomic_bytes(sm_req_t req);
    logic [LINE_BYTES-1:0] bytes;
    int                    first;
    bytes = '0;
    first = int'(req.addr[LINE_OFF_W-1:0]);
    for (int i = 0; i < (req.amo_64 ? 8 : 4); i++) bytes[first+i] = 1'b1;
    return bytes;
  endfunction

  function automatic int new_write(int gid, int sm, longint t_accept, longint base,
                                   logic [LINE_BYTES-1:0] mask, logic [LINE_W-1:0] data,
                                   bit value_open);
    int          widx;
    int          release_idx;
    line_history line;
    release_idx = warp_last_rel.exists(gid) ? warp_last_rel[gid] : -1;
    writes.push_back('{gid: gid, sm: sm, base: base, t_accept: t_accept, t_ack: NEVER,
                     mask: mask, data: data, release_idx: release_idx, value_open: value_open});
    widx = writes.size() - 1;
    line = make_line(base);
    for (int i = 0; i < LINE_BYTES; i++) begin
      byte_history history;
      if (!mask[i]) continue;
      if (line.byte_at[i] == null) line.byte_at[i] = new();
      history = line.byte_at[i];
      if (history.agent[sm] == null) begin
        int pos;
        history.agent[sm] = new();
        pos = history.writers.size();
        while (pos > 0 && history.writers[pos-1] > sm) pos--;
        history.writers.insert(pos, sm);
      end
      if (!history.agent[sm].warp.exists(gid)) history.agent[sm].warp[gid] = new();
      history.order.push_back(widx);
      history.agent[sm].order.push_back(widx);
      history.agent[sm].ack_max.push_back(NEVER);
      history.agent[sm].warp[gid].order.push_back(widx);
    end
    return widx;
  endfunction

  // ---------------------------------------------------------------------------
  // Atomic arithmetic, integer and fp32 (fp16x2 is left to the slice tests)
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] amo_apply(amo_op_e op, bit is64, logic [63:0] old,
                                            logic [63:0] operand, logic [63:0] compare);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    a = is64 ? old : {32'd0, old[31:0]};
    b = is64 ? operand : {32'd0, operand[31:0]};
    case (op)
      AMO_ADD: result = a + b;
      AMO_AND: result = a & b;
      AMO_OR: result = a | b;
      AMO_XOR: result = a ^ b;
      AMO_EXCH: result = b;
      AMO_CAS: result = (a == (is64 ? compare : {32'd0, compare[31:0]})) ? b : a;
      AMO_UMIN: result = (a < b) ? a : b;
      AMO_UMAX: result = (a > b) ? a : b;
      AMO_SMIN: begin
        if (is64) result = ($signed(a) < $signed(b)) ? a : b;
        else result = ($signed(a[31:0]) < $signed(b[31:0])) ? a : b;
      end
      AMO_SMAX: begin
        if (is64) result = ($signed(a) > $signed(b)) ? a : b;
        else result = ($signed(a[31:0]) > $signed(b[31:0])) ? a : b;
      end
      AMO_FADD32: result = {32'd0, f32_add(a[31:0], b[31:0])};
      default: result = a;
    endcase
    return is64 ? result : {32'd0, result[31:0]};
  endfunction


  // ---------------------------------------------------------------------------
  // Response check
  // ---------------------------------------------------------------------------
  // Reading a byte of a write orders only that byte, because a warp store
  // is many thread stores; seen entries are keyed by write and byte
  function automatic int seen_key(int widx, longint addr);
    return widx * LINE_BYTES + int'(addr & (LINE_BYTES - 1));
  endfunction

  function automatic bit has_seen(int gid, byte_history history, int agent, int widx);
    return history.seen_last.exists(gid) && history.seen_last[gid].exists(agent) &&
        history.seen_last[gid][agent] >= widx;
  endfunction

  // Only a write later than the latest seen of its agent raises the floor,
  // so only such a write enters the log
  function automatic void learn_write(int gid, int key);
    int          widx;
    line_history line;
    byte_history history;
    widx    = key / LINE_BYTES;
    line    = find_line(writes[widx].base);
    history = line.byte_at[key%LINE_BYTES];
    if (has_seen(gid, history, writes[widx].sm, widx)) return;
    history.seen_last[gid][writes[widx].sm] = widx;
    seen_log[gid].push_back(key);
  endfunction

  // A release that not even a SYS acquire of this warp meets is never
  // merged, so it is logged for later releases but not kept pending
  function automatic void learn_release(int gid, int release_idx);
    if (release_idx < 0) return;
    if (rel_learnt.exists(gid) && rel_learnt[gid].exists(release_idx)) return;
    rel_learnt[gid][release_idx] = 1;
    rel_log[gid].push_back(release_idx);
    if (scopes_meet(rel_scope[release_idx], rel_sm[release_idx], SCOPE_SYS, agent_of_gid(gid)))
      rel_pending[gid][release_idx] = 1;
  endfunction

  function automatic void note_seen(int gid, int key);
    if (key < 0) return;
    learn_write(gid, key);
    learn_release(gid, writes[key/LINE_BYTES].release_idx);
  endfunction

  function automatic string scope_text(scope_e scope);
    case (scope)
      SCOPE_CTA: return "cta";
      SCOPE_GPU: return "gpu";
      SCOPE_SYS: return "sys";
      default:   return "bad-scope";
    endcase
  endfunction

  // Full history of one byte, for the failure report, with the rule that
  // put each write in the load's floor as it stands now
  function automatic void dump_byte(longint addr, floor_t floor, int gid, int sm, scope_e scope,
                                    longint t_accept);
    byte_history history;
    $display("  history of 0x%010x (init %02x), floor: last accept %0d overall", addr, mem_default(
             addr), floor.any_accept);
    history = find_byte(addr);
    if (history == null) return;
    foreach (history.order[k]) begin
      int     widx;
      string  why;
      write_t wr;
      widx = history.order[k];
      wr   = writes[widx];
      why  = "";
      if (wr.t_accept < t_accept) begin
        if (wr.gid == gid && sm != HOST_SM) why = {why, " own-warp"};
        if (warp_vc.exists(
                gid
            ) && warp_vc[gid].exists(
                wr.gid
            ) && wr.t_accept < warp_vc[gid][wr.gid])
          why = {why, " released-to-warp"};
        if (has_seen(gid, history, wr.sm, widx)) why = {why, " seen-by-warp"};
        if (ack_visible(wr, gid, sm, scope, t_accept)) why = {why, " acknowledged"};
      end
      $display("    w%0d sm%0d warp %0d value %02x accepted %0d acknowledged %0d%s%s", widx, wr.sm,
               wr.gid % NUM_WARP, write_byte(widx, addr), wr.t_accept, wr.t_ack, co_before_floor(
               widx, floor) ? " [before floor]" : "", why == "" ? "" : {" floor:", why});
    end
  endfunction

  function automatic void check_bytes(int id, logic [LINE_BYTES-1:0] bytes, logic [LINE_W-1:0] data,
                                      string what);
    sm_req_t     req;
    int          gid;
    longint      base;
    longint      t_resp;
    line_history line;
    req    = ops[id].req;
    gid    = gid_of(ops[id].sm, req.warp);
    base   = line_base(req.addr);
    t_resp = ops[id].t_resp;
    line   = find_line(base);
    for (int i = 0; i < LINE_BYTES; i++) begin
      int match_idx;
      if (!bytes[i]) continue;
      bytes_checked++;
      if (!byte_legal(
              (line == null) ? null : line.byte_at[i],
              base + i,
              data[i*8+:8],
              load_floor[id][i],
              t_resp,
              match_idx
          )) begin
        tb_error($sformatf(
                 "sm%0d warp %0d %s %s 0x%010x byte %0d returned %02x, legal {%s } (accepted %0d, answered %0d)",
                 ops[id].sm,
                 req.warp,
                 scope_text(
                     req.scope
                 ),
                 what,
                 base,
                 i,
                 data[i*8+:8],
                 legal_set_text(
                     base + i, load_floor[id][i], ops[id].t_resp
                 ),
                 ops[id].t_accept,
                 ops[id].t_resp
                 ));
        dump_byte(base + i, load_floor[id][i], gid, ops[id].sm,
                  (req.op == SM_ATOMIC) ? SCOPE_GPU : req.scope, ops[id].t_accept);
        return;
      end
      if (match_idx >= 0) bytes_unique++;
      if (match_idx >= 0) note_seen(gid, seen_key(match_idx, base + i));
    end
  endfunction

  // A release keeps the warp's clock and the lengths of its logs; the logs
  // only grow, so those prefixes are what the warp had seen
  function automatic void on_release_done(int gid, int sm, scope_e scope);
    int r;
    r = num_rel++;
    if (warp_vc.exists(gid)) rel_vc[r] = warp_vc[gid];
    rel_vc[r][gid] = warp_fence_accept[gid];
    rel_gid[r]     = gid;
    rel_key_len[r] = seen_log.exists(gid) ? seen_log[gid].size() : 0;
    rel_rel_len[r] = rel_log.exists(gid) ? rel_log[gid].size() : 0;
    rel_scope[r]   = scope;
    rel_sm[r]      = sm;
    if (scope != SCOPE_CTA) warp_rel_cover[gid] = warp_fence_accept[gid];
    warp_last_rel[gid] = r;
  endfunction

  // Merges every pending release of a matching scope, including releases
  // learnt from the merged ones, until none is left. A release never
  // changes, so it is merged once per warp, and the logs of its warp are
  // read only past the part already merged.
  function automatic void on_acquire_done(int gid, int sm, scope_e scope);
    bit progress;
    if (scope == SCOPE_SYS && warp_fence_accept.exists(gid))
      warp_sys_acq[gid] = warp_fence_accept[gid];
    do begin
      int todo[$];
      progress = 0;
      if (rel_pending.exists(gid)) foreach (rel_pending[gid][r]) todo.push_back(r);
      foreach (todo[k]) begin
        int r;
        int source;
        int from;
        r = todo[k];
        if (!scopes_meet(rel_scope[r], rel_sm[r], scope, sm)) continue;
        rel_pending[gid].delete(r);
        progress = 1;
        foreach (rel_vc[r][x]) begin
          if (!warp_vc.exists(gid) || !warp_vc[gid].exists(x) || warp_vc[gid][x] < rel_vc[r][x])
            warp_vc[gid][x] = rel_vc[r][x];
        end
        source = rel_gid[r];
        from = (keys_merged.exists(gid) && keys_merged[gid].exists(source)) ?
            keys_merged[gid][source] : 0;
        for (int j = from; j < rel_key_len[r]; j++) learn_write(gid, seen_log[source][j]);
        if (rel_key_len[r] > from) keys_merged[gid][source] = rel_key_len[r];
        from = (rels_merged.exists(gid) && rels_merged[gid].exists(source)) ?
            rels_merged[gid][source] : 0;
        for (int j = from; j < rel_rel_len[r]; j++) learn_release(gid, rel_log[source][j]);
        if (rel_rel_len[r] > from) rels_merged[gid][source] = rel_rel_len[r];
      end
    end while (progress);
  endfunction

  function automatic void drop_write(int widx);
    line_history line;
    int          agent;
    int          gid;
    line  = find_line(writes[widx].base);
    agent = writes[widx].sm;
    gid   = writes[widx].gid;
    for (int i = 0; i < LINE_BYTES; i++) begin
      byte_history  history;
      agent_history own;
      warp_history  warp;
      int           pos;
      if (!writes[widx].mask[i]) continue;
      history = line.byte_at[i];
      own     = history.agent[agent];
      warp    = own.warp[gid];
      foreach (history.order[k]) begin
        if (history.order[k] == widx) begin
          history.order.delete(k);
          break;
        end
      end
      foreach (warp.order[k]) begin
        if (warp.order[k] == widx) begin
          warp.order.delete(k);
          break;
        end
      end
      pos = agent_pos(own, widx);
      if (pos < own.order.size() && own.order[pos] == widx) begin
        own.order.delete(pos);
        own.ack_max.delete(pos);
        if (pos < own.order.size()) redo_ack_max(own, pos);
      end
    end
  endfunction

  function automatic void on_accept(int id);
    sm_req_t                      req;
    int                           sm;
    int                           gid;
    longint                       base;
    logic        [LINE_BYTES-1:0] bytes;
    scope_e                       scope;
    line_history                  line;
    req  = ops[id].req;
    sm   = ops[id].sm;
    gid  = gid_of(sm, req.warp);
    base = line_base(req.addr);
    if (is_malformed(req)) return;
    case (req.op)
      SM_LOAD, SM_ATOMIC: begin
        bytes = (req.op == SM_LOAD) ? sector_bytes(req.sector_mask) : atomic_bytes(req);
        scope = (req.op == SM_ATOMIC) ? SCOPE_GPU : req.scope;
        line  = find_line(base);
        for (int i = 0; i < LINE_BYTES; i++) begin
          if (bytes[i])
            load_floor[id][i] = floor_of(
                gid, sm, scope, (line == null) ? null : line.byte_at[i], cycle
            );
        end
        if (req.op == SM_ATOMIC) store_write[id] = new_write(gid, sm, cycle, base, bytes, '0, 1);
      end
      SM_STORE: begin
        store_write[id] = new_write(gid, sm, cycle, base, req.byte_mask, req.data, 0);
      end
      default: warp_fence_accept[gid] = cycle;
    endcase
  endfunction

  function automatic void on_response(int id);
    sm_req_t                  req;
    sm_rsp_t                  rsp;
    int                       sm;
    int                       gid;
    logic    [LINE_BYTES-1:0] bytes;
    req = ops[id].req;
    rsp = ops[id].rsp;
    sm  = ops[id].sm;
    gid = gid_of(sm, req.warp);

    // Errors
    if (is_malformed(req)) begin
      if (rsp.err != ERR_MALFORMED)
        tb_error($sformatf(
                 "sm%0d warp %0d malformed op %s answered with err %0d",
                 sm,
                 req.warp,
                 req.op.name(),
                 rsp.err
                 ));
      return;
    end
    if (rsp.err == ERR_MALFORMED) begin
      tb_error($sformatf(
               "sm%0d warp %0d well-formed %s at 0x%010x answered ERR_MALFORMED",
               sm,
               req.warp,
               req.op.name(),
               req.addr
               ));
      return;
    end
    if (rsp.err == ERR_DATA) begin
      // A write-through that the host answered with an error wrote nothing
      if (req.op == SM_STORE && req.hc && variant_i && host_resp_of(
              line_base(req.addr)
          ) != AXI_RESP_OKAY) begin
        drop_write(store_write[id]);
        store_write.delete(id);
        return;
      end
      if (!((req.op == SM_LOAD || req.op == SM_ATOMIC) && line_has_error(line_base(req.addr))))
        tb_error(
            $sformatf(
            "sm%0d warp %0d %s at 0x%010x answered ERR_DATA", sm, req.warp, req.op.name(), req.addr
            ));
      if (req.op == SM_ATOMIC) writes[store_write[id]].value_open = 1;
      load_floor.delete(id);
      return;
    end
    if (rsp.err != ERR_NONE) begin
      tb_error($sformatf("sm%0d warp %0d answered with unknown err %0d", sm, req.warp, rsp.err));
      return;
    end

    case (req.op)
      SM_LOAD: begin
        bytes = sector_bytes(req.sector_mask);
        loads_checked++;
        for (int i = 0; i < LINE_BYTES; i++) begin
          if (!bytes[i] && rsp.data[i*8+:8] != 8'd0) begin
            tb_error($sformatf(
                     "sm%0d warp %0d load 0x%010x byte %0d outside the sector mask is %02x",
                     sm,
                     req.warp,
                     line_base(
                         req.addr
                     ),
                     i,
                     rsp.data[i*8+:8]
                     ));
            break;
          end
        end
        check_bytes(id, bytes, rsp.data, "load");
        load_floor.delete(id);
      end
      SM_STORE: begin
        note_ack(store_write[id], cycle);
        store_write.delete(id);
      end
      SM_ATOMIC: begin
        logic [LINE_W-1:0] old_line;
        logic [      63:0] old_word;
        logic [      63:0] new_word;
        int                first;
        int                widx;
        first = int'(req.addr[LINE_OFF_W-1:0]);
        bytes = atomic_bytes(req);
        if (!req.amo_64 && rsp.data[63:32] != 32'd0)
          tb_error($sformatf(
                   "sm%0d warp %0d 32-bit atomic old value not zero-extended: %016x",
                   sm,
                   req.warp,
                   rsp.data[63:0]
                   ));
        old_line = '0;
        old_line[first*8+:64] = rsp.data[63:0];
        widx = store_write[id];

        // The atomic's own write must not count against its read
        writes[widx].t_accept = NEVER;
        check_bytes(id, bytes, old_line, "atomic");
        old_word = rsp.data[63:0];
        new_word = amo_apply(req.amo_op, req.amo_64, old_word, req.amo_operand, req.amo_compare);
        writes[widx].data[first*8+:64] = new_word;
        writes[widx].t_accept = ops[id].t_accept;
        note_ack(widx, cycle);

        // fp16x2 sums are left to the atomic tests, so any value stays legal
        writes[widx].value_open = req.amo_op == AMO_FADD16X2;
        store_write.delete(id);
        load_floor.delete(id);
      end
      default: begin
        if (req.fence == FENCE_REL) on_release_done(gid, sm, req.scope);
        else on_acquire_done(gid, sm, req.scope);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Memory-side check: every strobed byte written to memory must be a
  // value that some SM wrote to that byte
  // ---------------------------------------------------------------------------
  function automatic bit value_was_written(longint addr, byte unsigned value);
    byte_history history;
    history = find_byte(addr);
    if (history == null) return 0;

    // Newest first, because a written-back byte mostly holds a recent write
    for (int k = history.order.size() - 1; k >= 0; k--) begin
      int widx;
      widx = history.order[k];
      if (writes[widx].value_open) return 1;
      if (write_byte(widx, addr) == value) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Host agent: threads of the host at system scope
  // ---------------------------------------------------------------------------
  function automatic int host_gid(int thread);
    return gid_of(HOST_SM, WARP_W'(thread));
  endfunction

  function automatic int host_write(int thread, longint t_accept, longint base,
                                    logic [LINE_BYTES-1:0] mask, logic [LINE_W-1:0] data);
    return new_write(host_gid(thread), HOST_SM, t_accept, base, mask, data, 0);
  endfunction

  function automatic void host_write_done(int widx, longint t_ack);
    note_ack(widx, t_ack);
  endfunction

  // A host fence takes effect at once; the test program issues it only
  // after the thread's earlier accesses have completed
  function automatic void host_fence(int thread, fence_e kind);
    int gid;
    gid = host_gid(thread);
    warp_fence_accept[gid] = cycle;
    if (kind == FENCE_REL) on_release_done(gid, HOST_SM, SCOPE_SYS);
    else on_acquire_done(gid, HOST_SM, SCOPE_SYS);
  endfunction

  function automatic floor_t host_floor(int thread, longint addr);
    return floor_of(host_gid(thread), HOST_SM, SCOPE_SYS, find_byte(addr), cycle);
  endfunction

  // Checks one byte a host read returned; 1 when legal
  function automatic bit host_check(int thread, longint addr, byte unsigned value, floor_t floor,
                                    longint t_accept, string what);
    int match_idx;
    bytes_checked++;
    if (!byte_legal(find_byte(addr), addr, value, floor, cycle, match_idx)) begin
      tb_error($sformatf(
               "host thread %0d %s 0x%010x returned %02x, legal {%s } (accepted %0d)",
               thread,
               what,
               addr,
               value,
               legal_set_text(
                   addr, floor, cycle
               ),
               t_accept
               ));
      dump_byte(addr, floor, host_gid(thread), HOST_SM, SCOPE_SYS, t_accept);
      return 0;
    end
    if (match_idx >= 0) begin
      bytes_unique++;
      note_seen(host_gid(thread), seen_key(match_idx, addr));
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Final memory image: once every write is acknowledged, each byte must
  // hold a write that no other write is known to follow
  // ---------------------------------------------------------------------------
  // Only the last write of each agent can be final, and only if it was
  // acknowledged no earlier than the latest accept of any write to the byte
  function automatic bit final_legal(longint addr, byte unsigned value, output string legal_text);
    bit          legal;
    longint      last_accept;
    byte_history history;
    legal_text = "";
    history    = find_byte(addr);
    if (history == null || history.order.size() == 0) begin
      legal_text = $sformatf("init %02x", mem_default(addr));
      return value == mem_default(addr);
    end
    last_accept = -1;
    foreach (history.order[k]) begin
      if (writes[history.order[k]].t_accept > last_accept)
        last_accept = writes[history.order[k]].t_accept;
    end
    legal = 0;
    foreach (history.writers[n]) begin
      int agent;
      int widx;
      agent = history.writers[n];
      if (history.agent[agent].order.size() == 0) continue;
      widx = history.agent[agent].order[$];
      if (writes[widx].t_ack < last_accept) continue;
      if (writes[widx].value_open) return 1;
      legal_text = {legal_text, $sformatf(" w%0d:%02x", widx, write_byte(widx, addr))};
      if (write_byte(widx, addr) == value) legal = 1;
    end
    return legal;
  endfunction

  // Compares count bytes from base in device memory (or host memory) with
  // the model; returns the number of wrong bytes and reports the first
  function automatic int check_image(longint base, int count, bit host_memory, string what);
    int wrong;
    wrong = 0;
    for (longint addr = base; addr < base + count; addr++) begin
      byte unsigned value;
      string        legal_text;
      value = host_memory ? host_read_byte(addr) : mem_read_byte(addr);
      if (!final_legal(addr, value, legal_text)) begin
        if (wrong == 0)
          tb_error($sformatf(
                   "%s: %s memory 0x%010x holds %02x, legal {%s }",
                   what,
                   host_memory ? "host" : "device",
                   addr,
                   value,
                   legal_text
                   ));
        wrong++;
      end
    end
    return wrong;
  endfunction

endpackage
