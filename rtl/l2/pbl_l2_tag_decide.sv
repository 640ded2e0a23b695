// =============================================================================
// pbl_l2_tag_decide.sv
// T3 decision of the slice tag pipeline
// =============================================================================

module pbl_l2_tag_decide
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input  op_t                       i_op,
    input  logic       [   TAG_W-1:0] i_tag,
    input  tag_row_t                  i_row,
    input  logic                      i_corr_any,
    input  logic       [ L2_WAYS-1:0] i_uncorr,
    input  logic       [ L2_WAYS-1:0] i_hit,
    input  logic                      i_victim_valid,
    input  logic       [L2_WAY_W-1:0] i_victim,
    input  logic       [   LRU_W-1:0] i_lru,
    input  logic       [L2_MSHRS-1:0] i_match,
    input  logic                      i_pw_hit,
    input  logic                      i_mshr_free,
    input  logic                      i_tgt_free,
    input  logic                      i_quota_ok,
    input  logic                      i_wbb_free,
    input  logic                      i_last,
    input  logic                      i_tok_full,
    input  logic       [ L2_WAYS-1:0] i_msel,
    input  maint_act_e                i_mact,
    input  logic                      i_wait_valid,
    input  logic       [ L2_WAYS-1:0] i_wait_ways,
    input  logic                      i_sys_swept,
    input  logic       [ L2_WAYS-1:0] i_owned,
    output t4_act_t                   o_act,
    output tag_row_t                  o_row,
    output logic       [   LRU_W-1:0] o_lru
);

  logic [  NUM_SECTOR-1:0] sect;
  logic [SECTOR_IDX_W-1:0] s;
  logic                    full_store;
  logic                    hit_any;
  logic [    L2_WAY_W-1:0] hit_way;
  logic                    match_any;
  logic [   L2_MSHR_W-1:0] match_idx;
  logic                    ecc_bad;
  logic                    direct_op;

  function automatic logic [L2_WAYS-1:0] entry_lv(input tag_row_t row);
    logic [L2_WAYS-1:0] lv;
    for (int w = 0; w < L2_WAYS; w++) lv[w] = row[w].lv;
    return lv;
  endfunction

  assign sect = i_op.hdr.sector_mask;
  assign s = sector_idx(sect);
  assign full_store = (i_op.hdr.byte_mask == '1);
  assign hit_any = (i_hit != '0);
  assign match_any = (i_match != '0);
  assign ecc_bad = i_corr_any || (i_uncorr != '0);

  // Host-coherent stores and atomics (variant I) go through the system port
  // under an MSHR that holds the line until the host answers
  assign direct_op  = (VARIANT == VARIANT_I) && i_op.hdr.hc &&
      ((i_op.hdr.kind == XREQ_STORE) || (i_op.hdr.kind == XREQ_ATOMIC));

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < L2_WAYS; w++) begin
      if (i_hit[w]) hit_way = hit_way | L2_WAY_W'(w);
    end
    match_idx = '0;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (i_match[m]) match_idx = match_idx | L2_MSHR_W'(m);
    end
  end

  always_comb begin
    tag_entry_t                  entry;
    tag_entry_t                  fresh;
    logic       [NUM_SECTOR-1:0] need;
    logic       [NUM_SECTOR-1:0] bad;
    logic       [NUM_SECTOR-1:0] missing;
    logic       [NUM_SECTOR-1:0] rest;
    logic       [NUM_SECTOR-1:0] readable;
    logic       [NUM_SECTOR-1:0] refetch;
    logic       [NUM_SECTOR-1:0] victim_dirty;
    logic       [   L2_WAYS-1:0] pick_sys;
    logic       [   L2_WAYS-1:0] pick_maint;
    logic       [   L2_WAYS-1:0] drop;
    logic       [   L2_WAYS-1:0] write;
    logic       [   L2_WAYS-1:0] wait_way;
    logic       [   L2_WAYS-1:0] stale;
    logic       [   L2_WAYS-1:0] lost;
    logic       [  L2_WAY_W-1:0] first;

    o_act            = '0;
    o_row            = i_row;
    o_lru            = i_lru;
    o_act.qact       = QACT_NONE;
    o_act.park       = PARK_QUOTA;
    o_act.way        = hit_way;
    o_act.victim     = i_victim;
    o_act.victim_tag = i_row[i_victim].tag;
    o_act.access_op  = BANK_READ;
    o_act.drsp_kind  = XRSP_DATA;
    o_act.mcmd.kind  = MCMD_POP;
    o_act.mcmd.mshr  = i_op.mshr;
    o_act.mcmd.line  = i_op.hdr.line;
    o_act.mcmd.part  = i_op.hdr.part;
    o_act.mcmd.done  = i_op.mdone;
    o_act.mcmd.hc    = i_op.mhc;

    entry            = '0;
    fresh            = '0;
    fresh.tag        = i_tag;
    fresh.hc         = i_op.hdr.hc;
    fresh.lv         = 1'b1;
    need             = '0;
    bad              = '0;
    missing          = '0;
    rest             = '0;
    readable         = '0;
    refetch          = '0;
    victim_dirty     = i_row[i_victim].lv ? i_row[i_victim].dirty : '0;
    pick_sys         = '0;
    pick_maint       = '0;
    drop             = '0;
    write            = '0;
    wait_way         = '0;
    stale            = '0;
    lost             = i_owned & ~entry_lv(i_row);
    first            = '0;

    if ((i_op.src == OPSRC_QUEUE) && (i_op.hdr.kind == XREQ_TOKEN)) begin
      // Tokens
      o_act.qact = QACT_POP;
      if (i_op.hdr.token == TOKEN_DRAIN) begin
        o_act.drain = 1'b1;
      end else if (VARIANT == VARIANT_D) begin
        o_act.drsp      = 1'b1;
        o_act.drsp_kind = XRSP_TOKEN;
      end else if (i_tok_full) begin
        o_act.qact = QACT_REWIND;
      end else begin
        o_act.tok_push = 1'b1;
      end

    end else if ((i_op.src == OPSRC_WALK) && (i_op.hdr.kind == XREQ_TOKEN)) begin
      // Answer a system acquire once its walk is over
      o_act.drsp      = 1'b1;
      o_act.drsp_kind = XRSP_TOKEN;
      o_act.tok_pop   = 1'b1;

    end else if (ecc_bad) begin
      // Scrub the row and run again
      for (int w = 0; w < L2_WAYS; w++) begin
        if (i_uncorr[w]) o_row[w] = '0;
      end
      o_act.row_write  = 1'b1;
      o_act.tag_corr   = i_corr_any;
      o_act.tag_uncorr = (i_uncorr != '0);
      o_act.mcmd_valid = (i_op.src == OPSRC_REPLAY);
      o_act.walk_again = (i_op.src == OPSRC_WALK);
      o_act.mcmd.kind  = MCMD_AGAIN;
      if (i_op.src == OPSRC_QUEUE) o_act.qact = QACT_REWIND;

    end else if (i_op.src == OPSRC_WALK) begin
      // Write back one dirty chosen line per pass and drop the clean ones to
      // invalidate. A line chosen by the command with its fill pending holds
      // the walk at this set; the system acquire walk skips such lines. A way
      // owned by an MSHR whose entry was lost to a tag error may hold any
      // line, so it holds the walk whatever the selection.
      for (int w = 0; w < L2_WAYS; w++) begin
        pick_sys[w]   = i_op.walk[WALK_SYS] && i_row[w].lv && i_row[w].hc;
        pick_maint[w] = i_op.walk[WALK_MAINT] && i_row[w].lv && i_msel[w];
        if (i_row[w].pend) begin
          pick_sys[w]   = 1'b0;
          pick_maint[w] = 1'b0;
        end
        drop[w] = pick_sys[w] || (pick_maint[w] && (i_mact == MACT_CLEAN_INV));
        write[w] = (pick_sys[w] || pick_maint[w]) && (i_row[w].dirty != '0);
        wait_way[w] = i_op.walk[WALK_MAINT] &&
            ((i_row[w].lv && i_msel[w] && i_row[w].pend) || lost[w]);
      end
      // A retry waits only for ways that were pending at the first visit
      if (i_wait_valid) wait_way = wait_way & i_wait_ways;
      first = '0;
      for (int w = L2_WAYS - 1; w >= 0; w--) begin
        if (write[w]) first = L2_WAY_W'(w);
      end
      for (int w = 0; w < L2_WAYS; w++) begin
        if (drop[w] && !write[w]) o_row[w] = '0;
        // A pending host-coherent line keeps its way and loses its valid
        // sectors, at the first visit of each system acquire walk only. A
        // walk held at this set comes back on every retry, and clearing the
        // line each time would undo the refetches that the hold waits for.
        if (i_op.walk[WALK_SYS] && !i_sys_swept && i_row[w].lv && i_row[w].hc &&
            i_row[w].pend) begin
          o_row[w].valid = '0;
          stale[w]       = 1'b1;
        end
      end
      o_act.row_write = (((drop & ~write) | stale) != '0);
      if (write != '0) begin
        o_act.walk_again = 1'b1;
        if (i_wbb_free) begin
          o_act.victim     = first;
          o_act.victim_tag = i_row[first].tag;
          o_act.evict      = i_row[first].dirty;
          o_act.wb_alloc   = 1'b1;
          o_act.row_write  = 1'b1;
          o_row[first]     = '0;
          // A cleaned line keeps its valid sectors; partial ones become invalid
          if (!drop[first] && (i_row[first].valid != '0)) begin
            o_row[first]       = i_row[first];
            o_row[first].dirty = '0;
          end
        end else begin
          o_act.walk_wait = 1'b1;
        end
      end else if (wait_way != '0) begin
        o_act.walk_again = 1'b1;
        o_act.walk_wait  = 1'b1;
        o_act.wait_ways  = wait_way;
      end

    end else if (i_op.src == OPSRC_REPLAY) begin
      // Target replay on the pinned way; the fetched sectors become valid at
      // the first replay after the fill
      entry = i_row[i_op.mway];
      // A way wiped by an uncorrectable tag error is rebuilt here, with the
      // host-coherent bit that the MSHR kept for the line, so that a system
      // acquire still drops it whatever the attribute of this target
      if (!entry.lv) entry.hc = i_op.mhc;
      entry.tag  = i_tag;
      entry.lv   = 1'b1;
      entry.pend = 1'b1;
      // A marked MSHR installs nothing; only the targets that joined before
      // the token read the marked data
      if (!i_op.mmark) entry.valid = entry.valid | (i_op.marrived & ~i_op.merr);
      readable = entry.valid;
      if (i_op.mmark && i_op.mearly) readable = readable | (i_op.marrived & ~i_op.merr);
      refetch          = i_op.mmark ? (~entry.valid & ~i_op.merr) : '0;
      o_act.way        = i_op.mway;
      o_act.mcmd_valid = 1'b1;
      o_act.lru_write  = 1'b1;
      o_lru            = lru_touch(i_lru, i_op.mway);
      case (i_op.hdr.kind)
        XREQ_LOAD: begin
          need    = sect & ~i_op.mdone;
          bad     = need & i_op.merr;
          missing = need & ~readable & ~i_op.merr;
          if (missing != '0) begin
            // Behind a mark the read covers every sector the marked one
            // brought, so no later target waits for a third read
            o_act.mcmd.kind  = MCMD_REARM;
            o_act.mcmd.fetch = missing | refetch;
            o_act.mcmd.dirty = (missing | refetch) & entry.dirty;
            o_act.mcmd.way   = i_op.mway;
          end else begin
            o_act.access = need & ~bad;
            o_act.sector_valid = '1;
            if (bad != '0) begin
              o_act.drsp        = 1'b1;
              o_act.drsp_sector = sector_idx(bad);
              rest              = bad & ~lowest_bit(bad);
            end
            if (rest != '0) begin
              o_act.mcmd.kind = MCMD_AGAIN;
              o_act.mcmd.done = i_op.mdone | (need & ~rest);
            end else begin
              o_act.mcmd.kind = MCMD_POP;
            end
          end
        end
        XREQ_STORE: begin
          if (direct_op && !i_op.mdone[s]) begin
            // Host-coherent: write through and wait for the B response
            o_act.mcmd.kind  = MCMD_REARM;
            o_act.mcmd.fetch = sect;
            o_act.mcmd.way   = i_op.mway;
          end else if (direct_op && i_op.merr[s]) begin
            o_act.drsp        = 1'b1;
            o_act.drsp_kind   = XRSP_ACK;
            o_act.drsp_sector = s;
            o_act.mcmd.kind   = MCMD_POP;
          end else if (direct_op) begin
            // Host-coherent: update the L2 copy, never dirty
            o_act.access       = sect;
            o_act.access_op    = BANK_WRITE;
            o_act.sector_valid = entry.valid;
            entry.valid[s]     = entry.valid[s] || full_store;
            o_act.mcmd.kind    = MCMD_POP;
          end else begin
            o_act.access       = sect;
            o_act.access_op    = BANK_WRITE;
            o_act.dirty_valid  = entry.dirty;
            o_act.sector_valid = entry.valid | entry.dirty;
            entry.dirty[s]     = 1'b1;
            entry.valid[s]     = entry.valid[s] || full_store;
            o_act.mcmd.kind    = MCMD_POP;
          end
        end
        default: begin
          if (direct_op) begin
            // Host-coherent atomic: the back end answers it from the host
            entry.valid[s] = 1'b0;
            if (!i_op.mdone[s]) begin
              o_act.mcmd.kind  = MCMD_REARM;
              o_act.mcmd.fetch = sect;
              o_act.mcmd.way   = i_op.mway;
            end else begin
              o_act.mcmd.kind = MCMD_POP;
            end
          end else if (i_op.merr[s]) begin
            o_act.drsp        = 1'b1;
            o_act.drsp_kind   = XRSP_ATOMIC;
            o_act.drsp_sector = s;
            o_act.mcmd.kind   = MCMD_POP;
          end else if (entry.valid[s]) begin
            o_act.access       = sect;
            o_act.access_op    = BANK_ATOMIC;
            o_act.dirty_valid  = entry.dirty;
            o_act.sector_valid = entry.valid | entry.dirty;
            entry.dirty[s]     = 1'b1;
            o_act.mcmd.kind    = MCMD_POP;
          end else begin
            o_act.mcmd.kind  = MCMD_REARM;
            o_act.mcmd.fetch = sect | refetch;
            o_act.mcmd.dirty = (sect | refetch) & entry.dirty;
            o_act.mcmd.way   = i_op.mway;
          end
        end
      endcase
      if (o_act.mcmd.kind == MCMD_POP) begin
        o_act.done = 1'b1;
        if (i_last) entry.pend = 1'b0;
      end
      o_row[i_op.mway] = entry;
      o_act.row_write  = 1'b1;

    end else if (match_any) begin
      // Wait behind the fill outstanding on the line
      if (!i_tgt_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_POOL;
      end else begin
        o_act.qact       = QACT_POP;
        o_act.miss       = 1'b1;
        o_act.mcmd_valid = 1'b1;
        o_act.mcmd.kind  = MCMD_JOIN;
        o_act.mcmd.mshr  = match_idx;
        // Sectors that the MSHR table may add to an outstanding fetch. A
        // line whose entry was lost has no valid bits to go by, so it never
        // widens.
        if (hit_any && !direct_op &&
            ((i_op.hdr.kind == XREQ_LOAD) || (i_op.hdr.kind == XREQ_ATOMIC))) begin
          o_act.mcmd.fetch = sect & ~i_row[hit_way].valid;
          o_act.mcmd.dirty = sect & ~i_row[hit_way].valid & i_row[hit_way].dirty;
        end
      end

    end else if (hit_any) begin
      // Line present
      entry           = i_row[hit_way];
      o_act.lru_write = 1'b1;
      o_lru           = lru_touch(i_lru, hit_way);
      case (i_op.hdr.kind)
        XREQ_LOAD: missing = sect & ~entry.valid;
        XREQ_ATOMIC: missing = sect & ~entry.valid;
        default: missing = '0;
      endcase
      if (direct_op) missing = sect;
      if (i_pw_hit && ((missing != '0) || (i_op.hdr.kind != XREQ_LOAD))) begin
        // A cleaned line is written back while it stays present; it is not
        // dirtied or fetched again before the B, so a line is never written
        // back twice at once and no read passes its write
        o_act.qact = QACT_PARK;
        o_act.park = PARK_PW;
        o_act.lru_write = 1'b0;
      end else if (missing == '0) begin
        o_act.qact = QACT_POP;
        o_act.hit = 1'b1;
        o_act.done = 1'b1;
        o_act.access = sect;
        o_act.sector_valid = '1;
        if (i_op.hdr.kind == XREQ_STORE) begin
          o_act.access_op   = BANK_WRITE;
          o_act.dirty_valid = entry.dirty;
          o_act.sector_valid = entry.valid | entry.dirty;
          entry.dirty[s]    = 1'b1;
          entry.valid[s]    = entry.valid[s] || full_store;
          o_act.row_write   = 1'b1;
        end else if (i_op.hdr.kind == XREQ_ATOMIC) begin
          o_act.access_op   = BANK_ATOMIC;
          o_act.dirty_valid = entry.dirty;
          o_act.sector_valid = entry.valid | entry.dirty;
          entry.dirty[s]    = 1'b1;
          o_act.row_write   = 1'b1;
        end
      end else if (!i_quota_ok) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_QUOTA;
        o_act.lru_write = 1'b0;
      end else if (!i_mshr_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_MSHR;
        o_act.lru_write = 1'b0;
      end else if (!i_tgt_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_POOL;
        o_act.lru_write = 1'b0;
      end else begin
        o_act.qact       = QACT_POP;
        o_act.miss       = 1'b1;
        o_act.mcmd_valid = 1'b1;
        o_act.mcmd.kind  = MCMD_ALLOC;
        o_act.mcmd.way   = hit_way;
        o_act.mcmd.hc    = entry.hc;
        o_act.mcmd.fetch = missing;
        o_act.mcmd.dirty = missing & entry.dirty;
        entry.pend       = 1'b1;
        o_act.row_write  = 1'b1;
        if (direct_op) begin
          o_act.mcmd.dirty = '0;
          if (i_op.hdr.kind == XREQ_ATOMIC) entry.valid[s] = 1'b0;
        end
      end
      o_row[hit_way] = entry;

    end else begin
      // Line absent: allocate a way
      o_act.way = i_victim;
      if (i_pw_hit) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_PW;
      end else if (!i_victim_valid) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_NOWAY;
      end else if ((victim_dirty != '0) && !i_wbb_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_WBB;
      end else if (((i_op.hdr.kind != XREQ_STORE) || direct_op) && !i_quota_ok) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_QUOTA;
      end else if (((i_op.hdr.kind != XREQ_STORE) || direct_op) && !i_mshr_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_MSHR;
      end else if (((i_op.hdr.kind != XREQ_STORE) || direct_op) && !i_tgt_free) begin
        o_act.qact = QACT_PARK;
        o_act.park = PARK_POOL;
      end else begin
        o_act.fresh     = 1'b1;
        o_act.evict     = victim_dirty;
        o_act.wb_alloc  = (victim_dirty != '0);
        o_act.row_write = 1'b1;
        o_act.lru_write = 1'b1;
        o_lru           = lru_touch(i_lru, i_victim);
        entry           = fresh;
        if ((i_op.hdr.kind == XREQ_STORE) && !direct_op) begin
          if (victim_dirty[s]) begin
            // The eviction holds this bank in this cycle, so the write goes
            // round once more and then hits the new line
            o_act.qact = QACT_REWIND;
          end else begin
            o_act.qact      = QACT_POP;
            o_act.miss      = 1'b1;
            o_act.done      = 1'b1;
            o_act.access    = sect;
            o_act.access_op = BANK_WRITE;
            entry.dirty[s]  = 1'b1;
            entry.valid[s]  = full_store;
          end
        end else begin
          o_act.qact       = QACT_POP;
          o_act.miss       = 1'b1;
          o_act.mcmd_valid = 1'b1;
          o_act.mcmd.kind  = MCMD_ALLOC;
          o_act.mcmd.way   = i_victim;
          o_act.mcmd.hc    = fresh.hc;
          o_act.mcmd.fetch = sect;
          entry.pend       = 1'b1;
        end
        o_row[i_victim] = entry;
      end
    end
  end

endmodule
