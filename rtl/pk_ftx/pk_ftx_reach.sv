// =============================================================================
// pk_ftx_reach.sv : learned reachability table of the fabric links
// =============================================================================

module pk_ftx_reach
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned LINKS   = BUILD.links,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [     15:0] i_reach_age,
  input logic [LINKS-1:0] i_link_up,

  // Announcements from pk_frx
  input logic       i_reach_valid,
  // verilator lint_off UNUSEDSIGNAL
  // Device bits above the build's device count are not kept
  input reach_upd_t i_reach,
  // verilator lint_on UNUSEDSIGNAL

  // Table access
  input  logic     i_tbl_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The window decodes seven address bits
  input  tbl_req_t i_tbl_req,
  // verilator lint_on UNUSEDSIGNAL
  output tbl_rsp_t o_tbl_rsp,

  output logic [DEVICES-1:0][LINKS-1:0] o_reach,
  output logic [  LINKS-1:0]            o_announcing
);

  localparam int unsigned LINK_IDX_W = $clog2(LINKS);

  // ---------------------------------------------------------------------------
  // Learning, aging and table writes
  // ---------------------------------------------------------------------------

  logic        [   DEVICES-1:0][LINKS-1:0] reach_r;
  logic        [     LINKS-1:0]            pinned_r;
  logic        [     LINKS-1:0][     15:0] age_r;
  logic                                    tbl_hit;
  logic                                    tbl_pin_word;
  logic        [LINK_IDX_W-1:0]            tbl_link;
  logic        [           1:0]            tbl_group;
  int unsigned                             tbl_base;
  logic                                    tbl_link_ok;
  logic                                    reach_link_ok;

  assign tbl_hit       = i_tbl_valid && i_tbl_req.table_id == TBL_REACH;
  assign tbl_pin_word  = i_tbl_req.addr[6];
  assign tbl_link      = i_tbl_req.addr[2+:LINK_IDX_W];
  assign tbl_group     = i_tbl_req.addr[1:0];
  assign tbl_base      = 32'(tbl_group) << 5;
  assign tbl_link_ok   = i_tbl_req.addr[5:2] < 4'(LINKS);
  assign reach_link_ok = i_reach.link < LINK_W'(LINKS);

  // A learned column is written whole in one cycle. A table write to the
  // same link in that cycle lands after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reach_r  <= '0;
      pinned_r <= '0;
      age_r    <= '0;
    end else begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (i_reach_valid && reach_link_ok && i_reach.link[LINK_IDX_W-1:0] == LINK_IDX_W'(l)) begin
          age_r[l] <= '0;
        end else if (age_r[l] != '1) begin
          age_r[l] <= age_r[l] + 1'b1;
        end
        if (!pinned_r[l]) begin
          if (!i_link_up[l] || (i_reach_age != '0 && age_r[l] == i_reach_age)) begin
            for (int unsigned d = 0; d < DEVICES; d++) begin
              reach_r[d][l] <= 1'b0;
            end
          end else if (i_reach_valid && reach_link_ok && i_reach.link[LINK_IDX_W-1:0] == LINK_IDX_W'(l)) begin
            for (int unsigned d = 0; d < DEVICES; d++) begin
              reach_r[d][l] <= i_reach.reach[d];
            end
          end
        end
      end
      if (tbl_hit && i_tbl_req.write && tbl_link_ok) begin
        if (tbl_pin_word) begin
          pinned_r[tbl_link] <= i_tbl_req.wdata[0];
        end else begin
          for (int unsigned b = 0; b < 32; b++) begin
            if (tbl_base + b < DEVICES) begin
              reach_r[tbl_base+b][tbl_link] <= i_tbl_req.wdata[b];
            end
          end
        end
      end
    end
  end

  // Table answer, one cycle after the request
  tbl_rsp_t tbl_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rsp_r <= '0;
    end else begin
      tbl_rsp_r.valid <= tbl_hit;
      tbl_rsp_r.rdata <= '0;
      if (tbl_hit && tbl_link_ok) begin
        if (tbl_pin_word) begin
          tbl_rsp_r.rdata <= 32'(pinned_r[tbl_link]);
        end else begin
          for (int unsigned b = 0; b < 32; b++) begin
            if (tbl_base + b < DEVICES) begin
              tbl_rsp_r.rdata[b] <= reach_r[tbl_base+b][tbl_link];
            end
          end
        end
      end
    end
  end

  assign o_tbl_rsp = tbl_rsp_r;

  // Links that announce any device, one cycle late
  logic [LINKS-1:0] announcing;
  logic [LINKS-1:0] announcing_r;

  always_comb begin
    announcing = '0;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      announcing = announcing | reach_r[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announcing_r <= '0;
    end else begin
      announcing_r <= announcing;
    end
  end

  assign o_reach      = reach_r;
  assign o_announcing = announcing_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tbl_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tbl_hit |=> o_tbl_rsp.valid)
    else $error("pk_ftx_reach: table access without an answer");

  a_tbl_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tbl_hit |=> !o_tbl_rsp.valid)
    else $error("pk_ftx_reach: table answer without an access");
`endif

endmodule
