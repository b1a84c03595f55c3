// =============================================================================
// tb_top.sv : two pk_fic devices joined by the fabric model
// =============================================================================

`ifndef TB_DUT
`define TB_DUT pk_fic
`endif

module tb_top;
  import pk_pkg::*;
  import tb_pkg::*;

  localparam int DEVS  = TB_DEVS;
  localparam int LINKS = TB_LINKS;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  // Core clock at 600 MHz. The APB clock runs at 333 MHz with an odd phase,
  // so the two never keep a fixed relation.
  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #833 clk = ~clk;

  initial begin
    #617;
    forever #1500 pclk = ~pclk;
  end

  tb_ctl_if #(.DEVS(DEVS)) ctl (
    .clk (clk),
    .pclk(pclk)
  );

  tb_apb_if apb[DEVS] (.pclk(pclk));

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------

  logic [DEVS-1:0]                        ing_tvalid;
  logic [DEVS-1:0]                        ing_tready;
  logic [DEVS-1:0][BEAT_W-1:0]            ing_tdata;
  logic [DEVS-1:0][BEAT_BYTES-1:0]        ing_tkeep;
  logic [DEVS-1:0]                        ing_tlast;
  logic [DEVS-1:0][ING_TUSER_W-1:0]       ing_tuser;
  logic [DEVS-1:0]                        egr_tvalid;
  logic [DEVS-1:0]                        egr_tready;
  logic [DEVS-1:0][BEAT_W-1:0]            egr_tdata;
  logic [DEVS-1:0][BEAT_BYTES-1:0]        egr_tkeep;
  logic [DEVS-1:0]                        egr_tlast;
  logic [DEVS-1:0][EGR_TUSER_W-1:0]       egr_tuser;
  logic [DEVS-1:0][EGR_PORTS-1:0]         egr_xoff;
  logic [DEVS-1:0][LINKS-1:0][WORD_W-1:0] tx_data;
  logic [DEVS-1:0][LINKS-1:0]             tx_valid;
  logic [DEVS-1:0][LINKS-1:0]             tx_ready;
  logic [DEVS-1:0][LINKS-1:0]             link_up;
  logic [DEVS-1:0][LINKS-1:0][WORD_W-1:0] rx_data;
  logic [DEVS-1:0][LINKS-1:0]             rx_valid;
  logic [DEVS-1:0]                        irq;
  logic [DEVS-1:0]                        presetn;
  logic [DEVS-1:0]                        psel;
  logic [DEVS-1:0]                        penable;
  logic [DEVS-1:0]                        pready;
  logic [DEVS-1:0]                        pslverr;

  for (genvar d = 0; d < DEVS; d++) begin : g_dev
    initial begin
      ing_tvalid[d] = 1'b0;
      ing_tdata[d]  = '0;
      ing_tkeep[d]  = '0;
      ing_tlast[d]  = 1'b0;
      ing_tuser[d]  = '0;
      egr_tready[d] = 1'b0;
      egr_xoff[d]   = '0;
      tx_ready[d]   = '0;
      link_up[d]    = '0;
      rx_data[d]    = '0;
      rx_valid[d]   = '0;
    end

    `TB_DUT #(
      .TOPOLOGY(TB_TOPOLOGY),
      .PROFILE (TB_PROFILE)
    ) u_fic (
      .i_clk       (clk),
      .i_rst_n     (ctl.rst_n[d]),
      .i_ing_tvalid(ing_tvalid[d]),
      .o_ing_tready(ing_tready[d]),
      .i_ing_tdata (ing_tdata[d]),
      .i_ing_tkeep (ing_tkeep[d]),
      .i_ing_tlast (ing_tlast[d]),
      .i_ing_tuser (ing_tuser[d]),
      .o_egr_tvalid(egr_tvalid[d]),
      .i_egr_tready(egr_tready[d]),
      .o_egr_tdata (egr_tdata[d]),
      .o_egr_tkeep (egr_tkeep[d]),
      .o_egr_tlast (egr_tlast[d]),
      .o_egr_tuser (egr_tuser[d]),
      .i_egr_xoff  (egr_xoff[d]),
      .o_tx_data   (tx_data[d]),
      .o_tx_valid  (tx_valid[d]),
      .i_tx_ready  (tx_ready[d]),
      .i_link_up   (link_up[d]),
      .i_rx_data   (rx_data[d]),
      .i_rx_valid  (rx_valid[d]),
      .i_pclk      (pclk),
      .i_presetn   (apb[d].presetn),
      .i_psel      (apb[d].psel),
      .i_penable   (apb[d].penable),
      .i_pwrite    (apb[d].pwrite),
      .i_paddr     (apb[d].paddr),
      .i_pwdata    (apb[d].pwdata),
      .i_pstrb     (apb[d].pstrb),
      .i_pprot     (apb[d].pprot),
      .o_prdata    (apb[d].prdata),
      .o_pready    (apb[d].pready),
      .o_pslverr   (apb[d].pslverr),
      .o_irq       (irq[d])
    );

    // -------------------------------------------------------------------------
    // Port rules
    // -------------------------------------------------------------------------

    assign presetn[d] = apb[d].presetn;
    assign psel[d]    = apb[d].psel;
    assign penable[d] = apb[d].penable;
    assign pready[d]  = apb[d].pready;
    assign pslverr[d] = apb[d].pslverr;

    // No port accepts a transfer while the core is in reset
    a_ing_reset: assert property (@(posedge clk) !ctl.rst_n[d] |-> !ing_tready[d])
      else tb_log::error($sformatf("device %0d: o_ing_tready high in core reset", d));
    a_egr_reset: assert property (@(posedge clk) !ctl.rst_n[d] |-> !egr_tvalid[d])
      else tb_log::error($sformatf("device %0d: o_egr_tvalid high in core reset", d));
    a_tx_reset: assert property (@(posedge clk) !ctl.rst_n[d] |-> tx_valid[d] == '0)
      else tb_log::error($sformatf("device %0d: o_tx_valid high in core reset", d));

    // Egress beat held until taken, byte enables per the stream rules
    a_egr_hold: assert property (@(posedge clk) disable iff (!ctl.rst_n[d])
      egr_tvalid[d] && !egr_tready[d] |=> egr_tvalid[d] && $stable(egr_tdata[d]) && $stable(egr_tkeep[d]) &&
                                          $stable(egr_tlast[d]) && $stable(egr_tuser[d]))
      else tb_log::error($sformatf("device %0d: egress beat changed before it was taken", d));
    a_egr_keep_full: assert property (@(posedge clk) disable iff (!ctl.rst_n[d])
      egr_tvalid[d] && !egr_tlast[d] |-> &egr_tkeep[d])
      else tb_log::error($sformatf("device %0d: egress beat before the last with tkeep %032h", d, egr_tkeep[d]));
    a_egr_keep_last: assert property (@(posedge clk) disable iff (!ctl.rst_n[d])
      egr_tvalid[d] && egr_tlast[d] |-> egr_tkeep[d] != '0 && ((egr_tkeep[d] & (egr_tkeep[d] + 1'b1)) == '0))
      else tb_log::error($sformatf("device %0d: last egress beat with tkeep %032h", d, egr_tkeep[d]));
    a_known: assert property (@(posedge clk) disable iff (!ctl.rst_n[d])
      !$isunknown(egr_tvalid[d]) && !$isunknown(ing_tready[d]) && !$isunknown(tx_valid[d]))
      else tb_log::error($sformatf("device %0d: unknown value on a valid or ready output", d));

    // The driver keeps the ingress rules itself
    a_ing_hold: assert property (@(posedge clk) disable iff (!ctl.rst_n[d])
      ing_tvalid[d] && !ing_tready[d] |=> ing_tvalid[d] && $stable(ing_tdata[d]) && $stable(ing_tlast[d]) &&
                                          $stable(ing_tkeep[d]) && $stable(ing_tuser[d]))
      else tb_log::error($sformatf("device %0d: testbench dropped an ingress beat before it was taken", d));

    // An error response only ends an access
    a_apb_err: assert property (@(posedge pclk) disable iff (!presetn[d])
      pslverr[d] && pready[d] |-> psel[d] && penable[d])
      else tb_log::error($sformatf("device %0d: pready with pslverr outside an access phase", d));
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

`ifdef TB_MESH
  tb_mesh_tests env;
`else
  tb_gaps env;
`endif

  initial begin
    env = new(ctl, apb[0], apb[1]);
    env.run();
  end

  // Outputs enter the environment as call arguments at the rising edge, and
  // the next inputs are driven from it at the falling edge. Verilator does not
  // see a method's effect on class members, so no block reads a member after
  // calling a method.
  always @(posedge clk) begin
    if (env != null)
      env.tick(ctl.rst_n, ing_tready, egr_tvalid, egr_tdata, egr_tkeep, egr_tlast, egr_tuser, tx_valid, tx_data, irq);
  end

  always @(negedge clk) begin
    if (env != null) begin
      for (int d = 0; d < DEVS; d++) begin
        ing_tvalid[d] = env.ing[d].tvalid;
        ing_tdata[d]  = env.ing[d].tdata;
        ing_tkeep[d]  = env.ing[d].tkeep;
        ing_tlast[d]  = env.ing[d].tlast;
        ing_tuser[d]  = env.ing[d].tuser;
        egr_tready[d] = env.egr[d].tready;
        egr_xoff[d]   = env.egr[d].xoff;
        for (int l = 0; l < LINKS; l++) begin
          tx_ready[d][l] = env.fe.tx_ready[d][l];
          link_up[d][l]  = env.fe.up[d][l];
          rx_valid[d][l] = env.fe.rx_valid[d][l];
          rx_data[d][l]  = env.fe.rx_data[d][l];
        end
      end
    end
  end
endmodule
