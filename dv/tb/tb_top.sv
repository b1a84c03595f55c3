// =============================================================================
// tb_top.sv : pk_fic devices joined by the fabric model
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
  localparam longint PCLK_PERIOD = 3000;

  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #833 clk = ~clk;

  initial begin
    #617;
    forever #(PCLK_PERIOD / 2) pclk = ~pclk;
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

    // -------------------------------------------------------------------------
    // Reset spacing
    // -------------------------------------------------------------------------

    // The tests must keep 16 i_pclk cycles between the end of one reset of
    // either domain and the start of the next, or the register crossing may
    // lose an access
    longint reset_end_at = -1;

    always @(posedge ctl.rst_n[d] or posedge presetn[d]) reset_end_at = $time;

    always @(negedge ctl.rst_n[d] or negedge presetn[d]) begin
      if ($time > 0 && reset_end_at >= 0 && $time - reset_end_at < 16 * PCLK_PERIOD)
        tb_log::error($sformatf("device %0d: a reset started %0d ps after the last reset ended, less than 16 i_pclk cycles",
                                d, $time - reset_end_at));
    end

    // -------------------------------------------------------------------------
    // xoff bound
    // -------------------------------------------------------------------------

    // Outputs read here are those of the cycle that ends at this edge, and
    // xoff_start holds the xoff sampled at the edge that began it. An episode
    // of port p runs from the first edge E that samples its xoff high. Within
    // it, a packet of p may start only as one of the first TB_XOFF_STARTS
    // starts, on one of the first TB_XOFF_STARTS beats presented from E, and
    // no later than cycle TB_XOFF_STARTS + 1 of an unbroken run of tready
    // from any edge of the episode. A later edge of the episode needs no
    // count of its own, because its starts are a subset of those counted.
    bit [EGR_PORTS-1:0] xoff_start;
    bit [EGR_PORTS-1:0] xoff_episode;
    int                 xoff_beats[EGR_PORTS];
    int                 xoff_starts[EGR_PORTS];
    int                 xoff_ready_run[EGR_PORTS];
    bit                 egr_last_valid;
    bit                 egr_last_ready;
    bit                 egr_open;

    always @(posedge clk) begin
      bit new_beat;
      bit first_beat;
      int port;
      if (!ctl.rst_n[d]) begin
        xoff_episode   = '0;
        egr_last_valid = 1'b0;
        egr_last_ready = 1'b0;
        egr_open       = 1'b0;
      end else begin
        new_beat   = egr_tvalid[d] && !(egr_last_valid && !egr_last_ready);
        first_beat = new_beat && !egr_open;
        port       = int'(egr_tuser[d][4:0]);
        for (int p = 0; p < EGR_PORTS; p++) begin
          if (!xoff_start[p]) begin
            xoff_episode[p] = 1'b0;
          end else if (!xoff_episode[p]) begin
            tb_xoff_stats::episodes++;
            xoff_episode[p]   = 1'b1;
            xoff_beats[p]     = 0;
            xoff_starts[p]    = 0;
            xoff_ready_run[p] = 0;
          end
          if (xoff_episode[p] && new_beat) xoff_beats[p]++;
        end

        if (first_beat && xoff_episode[port]) begin
          xoff_starts[port]++;
          tb_xoff_stats::starts++;
          if (xoff_beats[port] > tb_xoff_stats::last_beat) tb_xoff_stats::last_beat = xoff_beats[port];
          if (xoff_ready_run[port] + 1 > tb_xoff_stats::last_cycle) tb_xoff_stats::last_cycle = xoff_ready_run[port] + 1;
          if (xoff_starts[port] > TB_XOFF_STARTS)
            tb_log::error($sformatf("device %0d: packet %0d of port %0d started while its xoff was high", d,
                                    xoff_starts[port], port));
          if (xoff_beats[port] > TB_XOFF_STARTS)
            tb_log::error($sformatf("device %0d: a packet of port %0d started on beat %0d presented after its xoff was sampled high",
                                    d, port, xoff_beats[port]));
          if (xoff_ready_run[port] > TB_XOFF_STARTS)
            tb_log::error($sformatf("device %0d: a packet of port %0d started in cycle %0d of its xoff with tready high throughout",
                                    d, port, xoff_ready_run[port] + 1));
        end

        for (int p = 0; p < EGR_PORTS; p++)
          if (xoff_episode[p]) xoff_ready_run[p] = egr_tready[d] ? xoff_ready_run[p] + 1 : 0;
        if (egr_tvalid[d] && egr_tready[d]) egr_open = !egr_tlast[d];
        egr_last_valid = egr_tvalid[d];
        egr_last_ready = egr_tready[d];
      end
      xoff_start = egr_xoff[d];
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

`ifdef TB_MESH
  tb_mesh_tests env;
`elsif TB_THREE
  tb_three env;
`else
  tb_reboot env;
`endif

  initial begin
    env = new(ctl, apb[0], apb[1]);
`ifdef TB_THREE
    env.attach_apb(2, apb[2]);
`endif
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
