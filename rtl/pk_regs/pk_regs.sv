// =============================================================================
// pk_regs.sv : APB4 registers, tables, statistics and interrupts
// =============================================================================

module pk_regs
  import pk_pkg::*;
  import pk_regs_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned LINKS   = BUILD.links,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // APB4 slave
  input  logic                  i_pclk,
  input  logic                  i_presetn,
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [31:0]           i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic [31:0]           o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq,

  // Configuration, commands and table window
  output regs_cfg_t             o_cfg,
  output regs_cmd_t             o_cmd,
  output logic                  o_tbl_valid,
  output tbl_req_t              o_tbl_req,
  input  tbl_rsp_t              i_tbl_rsp,

  // Status
  input  logic [LINKS-1:0]      i_link_up,
  input  logic [PAGE_W:0]       i_free_pages,
  input  logic [DESC_W:0]       i_free_descs,
  input  logic [SLOT_W:0]       i_reo_free_slots,
  input  logic [DEVICES-1:0]    i_peer_synced,
  input  logic                  i_setup_rsp_valid,
  input  rsv_rsp_t              i_setup_rsp,

  // Statistics events
  input  ing_rx_stats_t         i_ing_rx_stats,
  input  buf_stats_t            i_buf_stats,
  input  voq_stats_t            i_voq_stats,
  input  ing_sched_stats_t      i_ing_sched_stats,
  input  seg_stats_t            i_seg_stats,
  input  ftx_stats_t            i_ftx_stats,
  input  frx_stats_t            i_frx_stats,
  input  reo_stats_t            i_reo_stats,
  input  egr_sched_stats_t      i_egr_sched_stats,
  input  ctl_stats_t            i_ctl_stats,
  input  egr_tx_stats_t         i_egr_tx_stats
);

  localparam int unsigned SYNC_STAGES = 2;

  // APB cycles that an access waits for a core that looks down
  localparam int unsigned CORE_WAIT = 16;

  // A table access times out after twice the longest table clear that
  // follows a core reset, during which the owners hold table accesses
  localparam int unsigned TABLE_CLEAR = (BUILD.descriptors > BUILD.voqs) ? BUILD.descriptors : BUILD.voqs;
  localparam int unsigned TBL_TIMEOUT = 2 * TABLE_CLEAR;
  localparam int unsigned TIMER_W     = $clog2(TBL_TIMEOUT);

  typedef enum logic [2:0] {
    C_IDLE,
    C_EXEC,
    C_RESULT,
    C_TABLE,
    C_RESP
  } core_state_e;

  // ---------------------------------------------------------------------------
  // APB side and clock crossing
  // ---------------------------------------------------------------------------

  logic      apb_req_valid;
  logic      apb_req_ready;
  regs_req_t apb_req;
  logic      apb_rsp_valid;
  regs_rsp_t apb_rsp;
  logic      core_req_valid;
  logic      core_req_ready;
  regs_req_t core_req;
  logic      core_rsp_valid;
  logic      core_rsp_ready;
  regs_rsp_t core_rsp;
  logic      apb_up;
  logic      core_seen;
  logic      apb_up_sync;
  logic      core_seen_sync;
  logic      core_up_r;
  logic      apb_seen_r;

  pk_regs_apb #(
    .SYNC_STAGES (SYNC_STAGES),
    .CORE_WAIT   (CORE_WAIT)
  ) u_apb (
    .i_pclk      (i_pclk),
    .i_presetn   (i_presetn),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_paddr     (i_paddr),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .o_prdata    (o_prdata),
    .o_pready    (o_pready),
    .o_pslverr   (o_pslverr),
    .o_req_valid (apb_req_valid),
    .i_req_ready (apb_req_ready),
    .o_req       (apb_req),
    .i_rsp_valid (apb_rsp_valid),
    .i_rsp       (apb_rsp),
    .i_core_up   (core_up_r),
    .o_core_seen (core_seen),
    .o_apb_up    (apb_up),
    .i_apb_seen  (apb_seen_r)
  );

  pk_cdc_req #(
    .WIDTH  ($bits(regs_req_t)),
    .STAGES (SYNC_STAGES)
  ) u_req_cdc (
    .i_src_clk   (i_pclk),
    .i_src_rst_n (i_presetn),
    .i_src_valid (apb_req_valid),
    .o_src_ready (apb_req_ready),
    .i_src_data  (apb_req),
    .i_dst_clk   (i_clk),
    .i_dst_rst_n (i_rst_n),
    .o_dst_valid (core_req_valid),
    .i_dst_ready (core_req_ready),
    .o_dst_data  (core_req)
  );

  // The APB side takes every answer, and drops one that arrives when no
  // access waits for it
  pk_cdc_req #(
    .WIDTH  ($bits(regs_rsp_t)),
    .STAGES (SYNC_STAGES)
  ) u_rsp_cdc (
    .i_src_clk   (i_clk),
    .i_src_rst_n (i_rst_n),
    .i_src_valid (core_rsp_valid),
    .o_src_ready (core_rsp_ready),
    .i_src_data  (core_rsp),
    .i_dst_clk   (i_pclk),
    .i_dst_rst_n (i_presetn),
    .o_dst_valid (apb_rsp_valid),
    .i_dst_ready (1'b1),
    .o_dst_data  (apb_rsp)
  );

  pk_sync #(
    .WIDTH  (1),
    .STAGES (SYNC_STAGES)
  ) u_apb_up_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (apb_up),
    .o_q     (apb_up_sync)
  );

  // Resets to one, so only a low echo really sent by the APB side lets the
  // core side come up
  pk_sync #(
    .WIDTH       (1),
    .STAGES      (SYNC_STAGES),
    .RESET_VALUE (1'b1)
  ) u_core_seen_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (core_seen),
    .o_q     (core_seen_sync)
  );

  // The core side comes up only once the APB side has seen it down, so every
  // access that the core reset interrupted has been answered with an error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_up_r  <= 1'b0;
      apb_seen_r <= 1'b0;
    end else begin
      core_up_r  <= core_up_r || !core_seen_sync;
      apb_seen_r <= apb_up_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Access engine
  // ---------------------------------------------------------------------------

  core_state_e        state_r;
  core_state_e        state_nxt;
  logic               abandon_r;
  regs_req_t          req_r;
  logic [TIMER_W-1:0] timer_r;
  logic               take;
  logic               fire;
  logic               wr_fire;
  logic               rd_fire;
  logic               table_issue;
  logic               table_reject;
  logic               flush_ok;
  logic               flush_reject;
  logic               table_done;
  logic               table_timeout;
  regs_rsp_t          rsp_r;
  logic               error_r;
  logic [31:0]        misc_rdata_r;
  logic [31:0]        cfg_rdata;
  logic [31:0]        cnt_rdata;
  logic               cfg_hit;
  logic               cnt_hit;
  logic               misc_hit;
  logic               aligned;

  // A request is taken only while the core sees the APB side up. One that
  // arrives before the core side is up was sent before a core reset and is
  // dropped without an answer.
  assign take           = core_req_valid && (state_r == C_IDLE) && core_up_r && apb_up_sync;
  assign core_req_ready = (state_r == C_IDLE) && core_req_valid && (!core_up_r || apb_up_sync);

  assign aligned = (req_r.addr[REG_SHIFT-1:0] == '0);
  assign fire    = (state_r == C_EXEC) && apb_up_sync;
  assign wr_fire = fire && req_r.write && aligned;
  assign rd_fire = fire && !req_r.write && aligned;

  assign table_done    = (state_r == C_TABLE) && i_tbl_rsp.valid;
  assign table_timeout = (state_r == C_TABLE) && !i_tbl_rsp.valid && (timer_r == TIMER_W'(TBL_TIMEOUT - 1));

  always_comb begin
    state_nxt = state_r;

    case (state_r)
      C_IDLE: begin
        if (take) begin
          state_nxt = C_EXEC;
        end
      end

      C_EXEC: begin
        if (!fire) begin
          state_nxt = C_IDLE;
        end else if (table_issue) begin
          state_nxt = C_TABLE;
        end else begin
          state_nxt = C_RESULT;
        end
      end

      C_RESULT: begin
        state_nxt = C_RESP;
      end

      C_TABLE: begin
        if (table_done || table_timeout) begin
          state_nxt = C_RESP;
        end
      end

      // The answer is dropped, never held, once the core has seen an APB
      // reset, because the new APB session must not receive it
      C_RESP: begin
        if (!core_rsp_valid || core_rsp_ready) begin
          state_nxt = C_IDLE;
        end
      end

      default: begin
        state_nxt = C_IDLE;
      end
    endcase
  end

  assign core_rsp_valid = (state_r == C_RESP) && apb_up_sync && !abandon_r;
  assign core_rsp       = rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= C_IDLE;
      abandon_r <= 1'b0;
      timer_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (take) begin
        abandon_r <= 1'b0;
      end else if ((state_r != C_IDLE) && !apb_up_sync) begin
        abandon_r <= 1'b1;
      end
      if ((state_r == C_TABLE) && (state_nxt == C_TABLE)) begin
        timer_r <= timer_r + 1'b1;
      end else begin
        timer_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      req_r <= core_req;
    end

    if (state_r == C_EXEC) begin
      error_r <= !(aligned && (cfg_hit || cnt_hit || misc_hit)) || table_reject || flush_reject;
    end

    if (state_r == C_RESULT) begin
      rsp_r.error <= error_r;
      rsp_r.rdata <= error_r ? '0 : (cfg_rdata | cnt_rdata | misc_rdata_r);
    end else if (state_r == C_TABLE) begin
      rsp_r.error <= !table_done || i_tbl_rsp.error;
      rsp_r.rdata <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands, table window, interrupts and status
  // ---------------------------------------------------------------------------

  logic [31:0]              cmd_wdata;
  logic [VOQ_W-1:0]         setup_voq_r;
  logic [DEV_W-1:0]         setup_peer_r;
  logic [PORT_W-1:0]        setup_port_r;
  logic [15:0]              setup_rate_r;
  logic [PAGE_W:0]          setup_min_r;
  logic [RSV_FLOW_W-1:0]    setup_flow_r;
  logic                     setup_granted_r;
  logic                     setup_status_valid_r;
  logic [TBL_ADDR_W-1:0]    tbl_addr_r;
  logic [31:0]              tbl_wdata_r;
  logic [31:0]              tbl_rdata_r;
  logic [31:0]              setup_status;
  logic [31:0]              setup_dest;
  logic [31:0]              setup_dest_wr;
  logic [IRQ_W-1:0]         irq_status_r;
  logic [IRQ_W-1:0]         irq_enable_r;
  logic [IRQ_W-1:0]         irq_events;
  logic [IRQ_W-1:0]         irq_set;
  logic [IRQ_W-1:0]         irq_clear;
  logic                     irq_r;
  logic                     setup_done_r;
  logic                     link_down_r;
  logic [LINKS-1:0]         link_up_r;
  logic [PAGE_W:0]          free_pages_r;
  logic [DESC_W:0]          free_descs_r;
  logic [SLOT_W:0]          reo_free_slots_r;
  logic [MAX_DEVICES-1:0]   peer_synced_r;
  regs_cmd_t                cmd_r;
  logic                     tbl_valid_r;
  tbl_req_t                 tbl_req_r;
  logic [TBL_CMD_W-1:0]     tbl_cmd;
  tbl_id_e                  tbl_id;

  function automatic logic [REG_WORD_W-1:0] word_of(reg_addr_t addr);
    return REG_WORD_W'(addr >> REG_SHIFT);
  endfunction

  function automatic logic hit_at(reg_addr_t addr, reg_addr_t reg_offset);
    return word_of(addr) == word_of(reg_offset);
  endfunction

  // The strobed bytes of a write over the old value
  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Destination device and egress port, laid out as a VOQ_ATTR entry
  always_comb begin
    setup_dest                         = 32'(setup_peer_r);
    setup_dest[SETUP_PORT_LSB+:PORT_W] = setup_port_r;
  end

  assign setup_dest_wr = merge_bytes(setup_dest, req_r.wdata, req_r.strb);

  // Bytes of a write whose strobe is low are zero for write-only and
  // write-one-to-clear registers
  assign cmd_wdata = merge_bytes('0, req_r.wdata, req_r.strb);
  assign tbl_cmd   = cmd_wdata[TBL_CMD_W-1:0];
  assign tbl_id    = tbl_id_e'(tbl_addr_r[TBL_ENTRY_W+:TBL_ID_W]);

  assign misc_hit = hit_at(req_r.addr, REG_FLUSH)
                 || hit_at(req_r.addr, REG_SETUP_VOQ)
                 || hit_at(req_r.addr, REG_SETUP_PEER)
                 || hit_at(req_r.addr, REG_SETUP_RATE)
                 || hit_at(req_r.addr, REG_SETUP_MIN)
                 || hit_at(req_r.addr, REG_SETUP_CMD)
                 || hit_at(req_r.addr, REG_SETUP_STATUS)
                 || hit_at(req_r.addr, REG_TBL_ADDR)
                 || hit_at(req_r.addr, REG_TBL_WDATA)
                 || hit_at(req_r.addr, REG_TBL_CMD)
                 || hit_at(req_r.addr, REG_TBL_RDATA)
                 || hit_at(req_r.addr, REG_IRQ_STATUS)
                 || hit_at(req_r.addr, REG_IRQ_ENABLE)
                 || hit_at(req_r.addr, REG_FREE_PAGES)
                 || hit_at(req_r.addr, REG_FREE_DESCS)
                 || hit_at(req_r.addr, REG_REO_FREE_SLOTS)
                 || hit_at(req_r.addr, REG_LINK_UP)
                 || hit_at(req_r.addr, REG_PEER_SYNCED)
                 || hit_at(req_r.addr, REG_PEER_SYNCED + reg_addr_t'(REG_STRIDE))
                 || hit_at(req_r.addr, REG_PEER_SYNCED + reg_addr_t'(2 * REG_STRIDE))
                 || hit_at(req_r.addr, REG_PEER_SYNCED + reg_addr_t'(3 * REG_STRIDE));

  // Only read and write commands on a table that has an owner are issued
  assign table_issue  = wr_fire && hit_at(req_r.addr, REG_TBL_CMD)
                        && ((tbl_cmd == TBL_CMD_READ) || (tbl_cmd == TBL_CMD_WRITE))
                        && (tbl_id inside {TBL_MAP, TBL_VOQ_ATTR, TBL_VOQ_MIN, TBL_MC_GROUP,
                                           TBL_MC_MEMBER, TBL_REACH, TBL_VOQ_STATE});
  assign table_reject = req_r.write && hit_at(req_r.addr, REG_TBL_CMD) && !table_issue;

  // A flush of a VOQ that the build does not have is refused
  assign flush_ok     = (32'(cmd_wdata[VOQ_W-1:0]) < BUILD.voqs);
  assign flush_reject = req_r.write && hit_at(req_r.addr, REG_FLUSH) && !flush_ok;

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_voq_r          <= '0;
      setup_peer_r         <= '0;
      setup_port_r         <= '0;
      setup_rate_r         <= '0;
      setup_min_r          <= '0;
      setup_flow_r         <= '0;
      setup_granted_r      <= 1'b0;
      setup_status_valid_r <= 1'b0;
      tbl_addr_r           <= '0;
      tbl_wdata_r          <= '0;
      tbl_rdata_r          <= '0;
      irq_enable_r         <= '0;
    end else begin
      if (wr_fire) begin
        if (hit_at(req_r.addr, REG_TBL_WDATA)) begin
          tbl_wdata_r <= merge_bytes(tbl_wdata_r, req_r.wdata, req_r.strb);
        end
        if (hit_at(req_r.addr, REG_SETUP_VOQ)) begin
          setup_voq_r <= VOQ_W'(merge_bytes(32'(setup_voq_r), req_r.wdata, req_r.strb));
        end
        if (hit_at(req_r.addr, REG_SETUP_PEER)) begin
          setup_peer_r <= setup_dest_wr[DEV_W-1:0];
          setup_port_r <= setup_dest_wr[SETUP_PORT_LSB+:PORT_W];
        end
        if (hit_at(req_r.addr, REG_SETUP_RATE)) begin
          setup_rate_r <= 16'(merge_bytes(32'(setup_rate_r), req_r.wdata, req_r.strb));
        end
        if (hit_at(req_r.addr, REG_SETUP_MIN)) begin
          setup_min_r <= (PAGE_W + 1)'(merge_bytes(32'(setup_min_r), req_r.wdata, req_r.strb));
        end
        if (hit_at(req_r.addr, REG_TBL_ADDR)) begin
          tbl_addr_r <= TBL_ADDR_W'(merge_bytes(32'(tbl_addr_r), req_r.wdata, req_r.strb));
        end
        if (hit_at(req_r.addr, REG_IRQ_ENABLE)) begin
          irq_enable_r <= IRQ_W'(merge_bytes(32'(irq_enable_r), req_r.wdata, req_r.strb));
        end
      end

      // A response in the cycle of a SETUP_CMD write is kept
      if (wr_fire && hit_at(req_r.addr, REG_SETUP_CMD)) begin
        setup_status_valid_r <= 1'b0;
      end
      if (i_setup_rsp_valid) begin
        setup_flow_r         <= i_setup_rsp.flow;
        setup_granted_r      <= i_setup_rsp.granted;
        setup_status_valid_r <= 1'b1;
      end

      if (table_done) begin
        tbl_rdata_r <= i_tbl_rsp.rdata;
      end
    end
  end

  // Command pulses and the table request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r       <= '0;
      tbl_valid_r <= 1'b0;
      tbl_req_r   <= '0;
    end else begin
      cmd_r.flush_valid <= wr_fire && hit_at(req_r.addr, REG_FLUSH) && flush_ok;
      cmd_r.setup_valid <= wr_fire && hit_at(req_r.addr, REG_SETUP_CMD);
      tbl_valid_r       <= table_issue;

      if (wr_fire && hit_at(req_r.addr, REG_FLUSH)) begin
        cmd_r.flush_voq <= cmd_wdata[VOQ_W-1:0];
      end
      if (wr_fire && hit_at(req_r.addr, REG_SETUP_CMD)) begin
        cmd_r.setup.release_flow <= cmd_wdata[SETUP_RELEASE_BIT];
        cmd_r.setup.flow         <= cmd_wdata[RSV_FLOW_W-1:0];
        cmd_r.setup.voq          <= setup_voq_r;
        cmd_r.setup.peer         <= setup_peer_r;
        cmd_r.setup_port         <= setup_port_r;
        cmd_r.setup.rate         <= setup_rate_r;
        cmd_r.setup.min_pages    <= setup_min_r;
      end
      if (table_issue) begin
        tbl_req_r.write    <= (tbl_cmd == TBL_CMD_WRITE);
        tbl_req_r.table_id <= tbl_id;
        tbl_req_r.addr     <= tbl_addr_r[TBL_ENTRY_W-1:0];
        tbl_req_r.wdata    <= tbl_wdata_r;
      end
    end
  end

  // The valids leave straight from their flops, which the reset clears at
  // its first edge. Every receiver shares the core reset, so a pulse in that
  // first cycle meets a unit that is itself being reset.
  assign o_cmd       = cmd_r;
  assign o_tbl_valid = tbl_valid_r;
  assign o_tbl_req   = tbl_req_r;

  // Status inputs and interrupt events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r        <= '0;
      link_down_r      <= 1'b0;
      setup_done_r     <= 1'b0;
      free_pages_r     <= '0;
      free_descs_r     <= '0;
      reo_free_slots_r <= '0;
      peer_synced_r    <= '0;
    end else begin
      link_up_r        <= i_link_up;
      link_down_r      <= |(link_up_r & ~i_link_up);
      setup_done_r     <= i_setup_rsp_valid;
      free_pages_r     <= i_free_pages;
      free_descs_r     <= i_free_descs;
      reo_free_slots_r <= i_reo_free_slots;
      peer_synced_r    <= '0;
      // The own device is not a peer, although pk_ctl keeps its bit set
      peer_synced_r[DEVICES-1:0] <= i_peer_synced & ~(DEVICES'(1'b1) << o_cfg.dev_id);
    end
  end

  always_comb begin
    irq_set                 = irq_events;
    irq_set[IRQ_SETUP_DONE] = setup_done_r;
    irq_set[IRQ_LINK_DOWN]  = link_down_r;
    irq_clear               = '0;
    if (wr_fire && hit_at(req_r.addr, REG_IRQ_STATUS)) begin
      irq_clear = cmd_wdata[IRQ_W-1:0];
    end
  end

  // A cause that is set and cleared in one cycle stays set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Read data of this group, registered in the execute cycle
  always_comb begin
    setup_status                    = 32'(setup_flow_r);
    setup_status[SETUP_GRANTED_BIT] = setup_granted_r;
    setup_status[SETUP_VALID_BIT]   = setup_status_valid_r;
  end

  always_ff @(posedge i_clk) begin
    misc_rdata_r <= '0;
    if (rd_fire) begin
      case (word_of(req_r.addr))
        word_of(REG_SETUP_VOQ):                                 misc_rdata_r <= 32'(setup_voq_r);
        word_of(REG_SETUP_PEER):                                misc_rdata_r <= setup_dest;
        word_of(REG_SETUP_RATE):                                misc_rdata_r <= 32'(setup_rate_r);
        word_of(REG_SETUP_MIN):                                 misc_rdata_r <= 32'(setup_min_r);
        word_of(REG_SETUP_STATUS):                              misc_rdata_r <= setup_status;
        word_of(REG_TBL_ADDR):                                  misc_rdata_r <= 32'(tbl_addr_r);
        word_of(REG_TBL_WDATA):                                 misc_rdata_r <= tbl_wdata_r;
        word_of(REG_TBL_RDATA):                                 misc_rdata_r <= tbl_rdata_r;
        word_of(REG_IRQ_STATUS):                                misc_rdata_r <= 32'(irq_status_r);
        word_of(REG_IRQ_ENABLE):                                misc_rdata_r <= 32'(irq_enable_r);
        word_of(REG_FREE_PAGES):                                misc_rdata_r <= 32'(free_pages_r);
        word_of(REG_FREE_DESCS):                                misc_rdata_r <= 32'(free_descs_r);
        word_of(REG_REO_FREE_SLOTS):                            misc_rdata_r <= 32'(reo_free_slots_r);
        word_of(REG_LINK_UP):                                   misc_rdata_r <= 32'(link_up_r);
        word_of(REG_PEER_SYNCED):                               misc_rdata_r <= peer_synced_r[0+:32];
        word_of(REG_PEER_SYNCED + reg_addr_t'(REG_STRIDE)):     misc_rdata_r <= peer_synced_r[32+:32];
        word_of(REG_PEER_SYNCED + reg_addr_t'(2 * REG_STRIDE)): misc_rdata_r <= peer_synced_r[64+:32];
        word_of(REG_PEER_SYNCED + reg_addr_t'(3 * REG_STRIDE)): misc_rdata_r <= peer_synced_r[96+:32];
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration and counters
  // ---------------------------------------------------------------------------

  pk_regs_cfg #(
    .BUILD (BUILD)
  ) u_cfg (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_addr  (req_r.addr),
    .i_wdata (req_r.wdata),
    .i_strb  (req_r.strb),
    .o_hit   (cfg_hit),
    .i_write (wr_fire),
    .i_read  (rd_fire),
    .o_rdata (cfg_rdata),
    .o_cfg   (o_cfg)
  );

  pk_regs_stats #(
    .BUILD (BUILD)
  ) u_stats (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_addr            (req_r.addr),
    .o_hit             (cnt_hit),
    .i_read            (rd_fire),
    .o_rdata           (cnt_rdata),
    .i_ing_rx_stats    (i_ing_rx_stats),
    .i_buf_stats       (i_buf_stats),
    .i_voq_stats       (i_voq_stats),
    .i_ing_sched_stats (i_ing_sched_stats),
    .i_seg_stats       (i_seg_stats),
    .i_ftx_stats       (i_ftx_stats),
    .i_frx_stats       (i_frx_stats),
    .i_reo_stats       (i_reo_stats),
    .i_egr_sched_stats (i_egr_sched_stats),
    .i_ctl_stats       (i_ctl_stats),
    .i_egr_tx_stats    (i_egr_tx_stats),
    .o_irq_events      (irq_events)
  );

  // verilator lint_off UNUSEDSIGNAL
  // APB protection and the reserved bits of SETUP_PEER are ignored
  logic unused;
  assign unused = ^{i_pprot, setup_dest_wr};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !(o_tbl_valid || o_cmd.flush_valid || o_cmd.setup_valid || o_irq))
  else $error("pk_regs: command or table request after the first edge of core reset");

  a_table_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_valid |-> (state_r == C_TABLE))
  else $error("pk_regs: table request outside a table access");

  a_table_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_valid |=> !o_tbl_valid)
  else $error("pk_regs: table request held for two cycles");

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cmd.flush_valid && o_cmd.setup_valid))
  else $error("pk_regs: two commands from one access");

  a_take_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_req_ready |-> (state_r == C_IDLE))
  else $error("pk_regs: request taken while busy");

  a_answer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (core_rsp_valid && !core_rsp_ready) |=> (!core_rsp_valid || $stable(core_rsp)))
  else $error("pk_regs: answer changed while offered");

  a_no_answer_abandoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_rsp_valid |-> !abandon_r)
  else $error("pk_regs: answer offered for an abandoned access");
`endif

endmodule
