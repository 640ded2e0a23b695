// =============================================================================
// pbl_core_host_cover.sv
// Host writes over partial dirty bytes
// =============================================================================

module pbl_core_host_cover
  import pbl_pkg::*;
#(
    parameter int NUM_SM    = 16,
    parameter int NUM_SLICE = 16
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [   NUM_SM-1:0] i_sm_req_valid,
    input sm_req_t    [   NUM_SM-1:0] i_sm_req,
    input logic       [   NUM_SM-1:0] o_sm_req_ready,
    input logic       [NUM_SLICE-1:0] o_mem_awvalid,
    input mem_ax_t    [NUM_SLICE-1:0] o_mem_aw,
    input logic       [NUM_SLICE-1:0] o_mem_arvalid,
    input mem_ax_t    [NUM_SLICE-1:0] o_mem_ar,
    input logic                       i_host_req_valid,
    input xreq_flit_t                 i_host_req
);

  typedef logic [LINE_ADDR_W+SECTOR_IDX_W-1:0] sector_key_t;

  // Bytes that SM stores wrote into a sector of a line that has not been read
  // from memory or written back since, so L2 can hold them only as dirty bytes
  logic [SECTOR_BYTES-1:0] stored_bytes             [sector_key_t];
  bit                      host_over_partial = 1'b0;

  function automatic sector_key_t key_of(logic [LINE_ADDR_W-1:0] line, int sector);
    return {line, SECTOR_IDX_W'(sector)};
  endfunction

  function automatic void forget_line(logic [LINE_ADDR_W-1:0] line);
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      if (stored_bytes.exists(key_of(line, sector))) stored_bytes.delete(key_of(line, sector));
    end
  endfunction

  always @(posedge i_clk) begin
    host_over_partial <= 1'b0;
    if (!i_rst_n) begin
      stored_bytes.delete();
    end else begin
      // Host stores, one sector per flit
      if (i_host_req_valid && (i_host_req.hdr.kind == XREQ_STORE)) begin
        for (int sector = 0; sector < NUM_SECTOR; sector++) begin
          sector_key_t key;
          key = key_of(i_host_req.hdr.line, sector);
          if (i_host_req.hdr.sector_mask[sector] && stored_bytes.exists(
                  key
              ) && (stored_bytes[key] != '1) && |(stored_bytes[key] & i_host_req.hdr.byte_mask))
            host_over_partial <= 1'b1;
        end
      end

      for (int sm = 0; sm < NUM_SM; sm++) begin
        logic [LINE_ADDR_W-1:0] line;
        if (!(i_sm_req_valid[sm] && o_sm_req_ready[sm]) || (i_sm_req[sm].op != SM_STORE)) continue;
        line = i_sm_req[sm].addr[PA_W-1:LINE_OFF_W];
        for (int sector = 0; sector < NUM_SECTOR; sector++) begin
          logic [SECTOR_BYTES-1:0] bytes;
          bytes = i_sm_req[sm].byte_mask[sector*SECTOR_BYTES+:SECTOR_BYTES];
          if (bytes == '0) continue;
          if (!stored_bytes.exists(key_of(line, sector))) stored_bytes[key_of(line, sector)] = '0;
          stored_bytes[key_of(line, sector)] |= bytes;
        end
      end

      // A read fills the line's sectors and a write-back cleans them
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        if (o_mem_arvalid[slice]) forget_line(o_mem_ar[slice].addr[PA_W-1:LINE_OFF_W]);
        if (o_mem_awvalid[slice]) forget_line(o_mem_aw[slice].addr[PA_W-1:LINE_OFF_W]);
      end
    end
  end

  c_host_write_partial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) host_over_partial);

endmodule

// Variant I has no host source, so the cover is hit in variant D builds only
bind pbl_core pbl_core_host_cover #(
    .NUM_SM   (NUM_SM),
    .NUM_SLICE(NUM_SLICE)
) u_host_cover (.*);
