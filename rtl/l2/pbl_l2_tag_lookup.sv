// =============================================================================
// pbl_l2_tag_lookup.sv
// T2 tag check, compare and victim select
// =============================================================================

module pbl_l2_tag_lookup
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
(
    input  logic     [   ROW_W-1:0] i_raw,
    input  logic                    i_bypass_valid,
    input  tag_row_t                i_bypass_row,
    input  logic     [   TAG_W-1:0] i_tag,
    input  logic     [ L2_WAYS-1:0] i_allowed,
    input  logic     [   LRU_W-1:0] i_lru,
    output tag_row_t                o_row,
    output tag_row_t                o_compare_row,
    output logic                    o_corr_any,
    output logic     [ L2_WAYS-1:0] o_uncorr,
    output logic     [  SYND_W-1:0] o_syndrome,
    output logic     [ L2_WAYS-1:0] o_bad,
    output logic     [ L2_WAYS-1:0] o_hit,
    output logic                    o_victim_valid,
    output logic     [L2_WAY_W-1:0] o_victim
);

  tag_row_t               raw_row;
  tag_row_t               fixed_row;
  tag_row_t               use_row;
  logic     [L2_WAYS-1:0] corr;
  logic     [L2_WAYS-1:0] uncorr;
  logic     [ SYND_W-1:0] syndrome    [L2_WAYS];
  logic     [L2_WAYS-1:0] bad;
  logic     [L2_WAYS-1:0] first_bad;
  logic     [L2_WAYS-1:0] allowed;
  logic     [L2_WAYS-1:0] empty;
  logic     [L2_WAYS-1:0] first_empty;

  // ---------------------------------------------------------------------------
  // Syndrome per way
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < L2_WAYS; w++) begin : g_way
    logic [ENTRY_W-1:0] fixed;

    assign raw_row[w] = i_raw[w*CODE_W+:ENTRY_W];

    pbl_secded_dec #(
        .DATA_W(ENTRY_W),
        .CHK_W (ECC_W)
    ) u_dec (
        .i_data         (i_raw[w*CODE_W+:ENTRY_W]),
        .i_check        (i_raw[w*CODE_W+ENTRY_W+:ECC_W]),
        .o_data         (fixed),
        .o_syndrome     (syndrome[w]),
        .o_corrected    (corr[w]),
        .o_uncorrectable(uncorr[w])
    );

    assign fixed_row[w] = fixed;
  end

  // A forwarded row was built by the pipeline, so its check bits are not read
  assign use_row       = i_bypass_valid ? i_bypass_row : raw_row;
  assign o_row         = i_bypass_valid ? i_bypass_row : fixed_row;
  assign o_compare_row = use_row;
  assign o_corr_any    = !i_bypass_valid && (corr != '0);
  assign o_uncorr      = i_bypass_valid ? '0 : uncorr;

  // The lowest failing way reports its syndrome. The tag of that way is
  // picked in T3 from the corrected row, which holds the raw entry where the
  // error is uncorrectable.
  assign bad           = corr | uncorr;
  assign first_bad     = lowest_way(bad);
  assign o_bad         = i_bypass_valid ? '0 : bad;

  always_comb begin
    o_syndrome = '0;
    for (int w = 0; w < L2_WAYS; w++) begin
      o_syndrome = o_syndrome | (first_bad[w] ? syndrome[w] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Raw compare
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      o_hit[w] = use_row[w].lv && (use_row[w].tag == i_tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Victim
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      allowed[w] = i_allowed[w] && !(use_row[w].lv && use_row[w].pend);
      empty[w]   = allowed[w] && !use_row[w].lv;
    end
  end

  // The lowest empty allowed way goes first, then the LRU choice
  assign first_empty = lowest_way(empty);

  always_comb begin
    logic [L2_WAY_W-1:0] empty_way;
    empty_way = '0;
    for (int w = 0; w < L2_WAYS; w++) begin
      if (first_empty[w]) empty_way = empty_way | L2_WAY_W'(w);
    end
    o_victim_valid = (allowed != '0);
    o_victim       = (empty != '0) ? empty_way : lru_victim(i_lru, allowed);
  end

endmodule
