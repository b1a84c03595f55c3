// =============================================================================
// pk_egr_sched_rsv.sv : reserved flows, their token buckets and admission
// =============================================================================

module pk_egr_sched_rsv
  import pk_pkg::*;
#(
  parameter  build_t      BUILD  = BUILD_DEFAULT,
  localparam int unsigned FLOWS  = BUILD.rsv_flows,
  localparam int unsigned FLOW_W = $clog2(FLOWS),
  localparam int unsigned SRC_W  = $clog2(BUILD.devices),
  localparam int unsigned QID_W  = PORT_W + TC_W
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  regs_cfg_t                            i_cfg,
  input  logic                                 i_rsv_valid,
  input  rsv_req_t                             i_rsv,
  output logic                                 o_rsv_rsp_valid,
  output rsv_rsp_t                             o_rsv_rsp,
  input  logic                                 i_walk_valid,
  output logic                                 o_walk_ready,
  input  logic      [   FLOW_W-1:0]            i_walk_flow,
  input  logic      [    DEV_W-1:0]            i_walk_dev,
  input  logic                                 i_reset_valid,
  input  logic      [    DEV_W-1:0]            i_reset_dev,
  input  logic                                 i_evt_valid,
  input  logic      [    QID_W-1:0]            i_evt_qid,
  input  logic      [    SRC_W-1:0]            i_evt_src,
  input  logic                                 i_evt_on,
  output logic                                 o_refresh_valid,
  input  logic                                 i_refresh_ready,
  output logic      [    QID_W-1:0]            o_refresh_qid,
  output logic      [    SRC_W-1:0]            o_refresh_src,
  output logic      [    FLOWS-1:0]            o_flow_ready,
  output logic      [    FLOWS-1:0][QID_W-1:0] o_flow_qid,
  output logic      [    FLOWS-1:0][SRC_W-1:0] o_flow_src,
  output logic      [EGR_PORTS-1:0]            o_port_ready,
  input  logic                                 i_consume_valid,
  input  logic      [   FLOW_W-1:0]            i_consume_flow
);

  // A bucket is filled once every FLOWS cycles with its 8.8 rate, so tokens
  // count bytes in units of 2^(FLOW_W - 8) and a fill adds the rate as it
  // is. They are capped at two credits, and a credit lowers the top two bits.
  localparam int unsigned RATE_W = 16;
  localparam int unsigned SUM_W = RATE_W + 1;
  localparam int unsigned TOKEN_W = 21 - FLOW_W;
  localparam logic [TOKEN_W-1:0] TOKENS_CREDIT = TOKEN_W'(1) << (TOKEN_W - 2);
  localparam logic [TOKEN_W-1:0] TOKENS_CAP = TOKEN_W'(1) << (TOKEN_W - 1);
  localparam int unsigned FILL_W = ((TOKEN_W > RATE_W) ? TOKEN_W : RATE_W) + 1;

  typedef struct packed {
    logic              valid;
    logic [QID_W-1:0]  qid;
    logic [DEV_W-1:0]  peer;
    logic [RATE_W-1:0] rate;
  } flow_t;

  localparam int unsigned FLOW_BITS = $bits(flow_t);

  flow_t                             flow_r         [FLOWS];
  logic  [     FLOWS-1:0]            current_r;
  logic  [     FLOWS-1:0]            active_r;
  logic  [     FLOWS-1:0]            refresh_r;
  logic  [   TOKEN_W-1:0]            tokens_r       [FLOWS];
  logic  [ EGR_PORTS-1:0][SUM_W-1:0] reserved_r;

  // Entry of the flow selected one-hot, read as an AND-OR of the table
  function automatic flow_t flow_at(logic [FLOWS-1:0] select);
    logic [FLOW_BITS-1:0] word;
    word = '0;
    for (int unsigned flow = 0; flow < FLOWS; flow++) begin
      word = word | (FLOW_BITS'(flow_r[flow]) & {FLOW_BITS{select[flow]}});
    end
    return flow_t'(word);
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Stage 1 selects the flow entry and one port's reserved rate, that of the
  // requested port for a setup and that of the flow's port for a release.
  // Stage 2 decides and commits. The entry or rate written by the previous
  // commit is forwarded into stage 2. The flow and the port are decoded
  // one-hot, so that the reads are AND-OR selects.
  logic                              r1_valid_r;
  logic                              r1_walk_r;
  logic                              r1_release_r;
  logic                              r1_in_range_r;
  logic                              r1_fresh_r;
  logic  [    FLOW_W-1:0]            r1_flow_r;
  logic  [RSV_FLOW_W-1:0]            r1_req_flow_r;
  logic  [     QID_W-1:0]            r1_qid_r;
  logic  [     DEV_W-1:0]            r1_peer_r;
  logic  [    RATE_W-1:0]            r1_rate_r;
  flow_t                             r1_entry_r;
  logic  [     SUM_W-1:0]            r1_reserved_r;
  logic  [    RATE_W-1:0]            r1_port_rate_r;
  logic  [     QID_W-1:0]            req_qid;
  logic  [    FLOW_W-1:0]            req_flow;
  logic  [     FLOWS-1:0]            req_flow_sel;
  flow_t                             req_entry;
  logic  [    PORT_W-1:0]            rate_port_read;
  logic  [ EGR_PORTS-1:0]            rate_sel;
  logic  [     SUM_W-1:0]            rate_read;
  logic  [    RATE_W-1:0]            port_rate_read;

  assign o_walk_ready = i_rst_n && !i_rsv_valid;
  assign req_qid      = {i_rsv.voq[TC_W+:PORT_W], i_rsv.voq[TC_W-1:0]};
  assign req_flow     = i_rsv_valid ? i_rsv.flow[FLOW_W-1:0] : i_walk_flow;
  assign req_flow_sel = FLOWS'(1'b1) << req_flow;

  assign req_entry = flow_at(req_flow_sel);

  assign rate_port_read = (i_rsv_valid && !i_rsv.release_flow) ? req_qid[QID_W-1-:PORT_W] :
                          req_entry.qid[QID_W-1-:PORT_W];
  assign rate_sel       = EGR_PORTS'(1'b1) << rate_port_read;

  always_comb begin
    rate_read      = '0;
    port_rate_read = '0;
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      rate_read      = rate_read | (reserved_r[port] & {SUM_W{rate_sel[port]}});
      port_rate_read = port_rate_read | (i_cfg.port_rate[port] & {RATE_W{rate_sel[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_rsv_valid || i_walk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_walk_r      <= !i_rsv_valid;
    r1_release_r   <= !i_rsv_valid || i_rsv.release_flow;
    r1_in_range_r  <= !i_rsv_valid || ({1'b0, i_rsv.flow} < (RSV_FLOW_W + 1)'(FLOWS));
    r1_fresh_r     <= !(i_reset_valid && (i_reset_dev == i_rsv.peer));
    r1_req_flow_r  <= i_rsv.flow;
    r1_flow_r      <= req_flow;
    r1_qid_r       <= req_qid;
    r1_peer_r      <= i_rsv_valid ? i_rsv.peer : i_walk_dev;
    r1_rate_r      <= i_rsv.rate;
    r1_entry_r     <= req_entry;
    r1_reserved_r  <= rate_read;
    r1_port_rate_r <= port_rate_read;
  end

  logic               last_valid_r;
  logic  [FLOW_W-1:0] last_flow_r;
  flow_t              last_entry_r;
  logic               last_port_valid_r;
  logic  [PORT_W-1:0] last_port_r;
  logic  [ SUM_W-1:0] last_reserved_r;
  flow_t              entry;
  logic  [ SUM_W-1:0] req_reserved;
  logic               grant;
  logic               write_entry;
  flow_t              new_entry;
  logic               change_rate;
  logic  [PORT_W-1:0] rate_port;
  logic  [ SUM_W-1:0] rate_value;
  logic  [ SUM_W-1:0] release_reserved;

  // Both forwarding choices are added and compared in parallel, and the
  // forwarded one is selected after the sums
  logic             entry_forward;
  logic             req_forward;
  logic [SUM_W-1:0] req_sum;
  logic [SUM_W-1:0] req_sum_forward;
  logic             req_fits;
  logic             req_fits_forward;

  assign entry_forward    = last_valid_r && (last_flow_r == r1_flow_r);
  assign req_forward      = last_port_valid_r && (last_port_r == r1_qid_r[QID_W-1-:PORT_W]);
  assign req_sum          = r1_reserved_r + SUM_W'(r1_rate_r);
  assign req_sum_forward  = last_reserved_r + SUM_W'(r1_rate_r);
  assign req_fits         = req_sum <= SUM_W'(r1_port_rate_r);
  assign req_fits_forward = req_sum_forward <= SUM_W'(r1_port_rate_r);

  always_comb begin
    logic [SUM_W-1:0] add_value;
    logic             add_fits;

    entry        = entry_forward ? last_entry_r : r1_entry_r;
    req_reserved = req_forward ? last_reserved_r : r1_reserved_r;
    add_value    = req_forward ? req_sum_forward : req_sum;
    add_fits     = req_forward ? req_fits_forward : req_fits;

    // A forwarded valid entry was granted by the last commit, which left its
    // port's reserved rate in last_reserved_r
    if (entry_forward ||
        (last_port_valid_r && (last_port_r == r1_entry_r.qid[QID_W-1-:PORT_W]))) begin
      release_reserved = last_reserved_r;
    end else begin
      release_reserved = r1_reserved_r;
    end

    grant            = 1'b0;
    write_entry      = 1'b0;
    new_entry        = entry;
    change_rate      = 1'b0;
    rate_port        = r1_qid_r[QID_W-1-:PORT_W];
    rate_value       = req_reserved;

    if (!r1_valid_r || !r1_in_range_r) begin
      grant = 1'b0;
    end else if (r1_release_r) begin
      // A release names the flow and its source device. The walk keeps a
      // flow that the source's current session set up.
      if (entry.valid && (entry.peer == r1_peer_r) && !(r1_walk_r && current_r[r1_flow_r])) begin
        grant           = 1'b1;
        write_entry     = 1'b1;
        new_entry.valid = 1'b0;
        change_rate     = 1'b1;
        rate_port       = entry.qid[QID_W-1-:PORT_W];
        rate_value      = release_reserved - SUM_W'(entry.rate);
      end
    end else if (entry.valid) begin
      // A repeated setup gets the same answer
      grant = (entry.qid == r1_qid_r) && (entry.peer == r1_peer_r) && (entry.rate == r1_rate_r);
    end else if (({1'b0, r1_peer_r} < (DEV_W + 1)'(BUILD.devices)) && add_fits) begin
      grant           = 1'b1;
      write_entry     = 1'b1;
      new_entry.valid = 1'b1;
      new_entry.qid   = r1_qid_r;
      new_entry.peer  = r1_peer_r;
      new_entry.rate  = r1_rate_r;
      change_rate     = 1'b1;
      rate_value      = add_value;
    end
  end

  // Flows set up since the latest reset of their source. A setup taken
  // before that reset, or meeting it in stage 2, is of the old session.
  logic setup_granted;
  logic setup_fresh;

  assign setup_granted = r1_valid_r && r1_in_range_r && !r1_release_r && grant;
  assign setup_fresh   = r1_fresh_r && !(i_reset_valid && (i_reset_dev == r1_peer_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
    end else begin
      for (int unsigned flow = 0; flow < FLOWS; flow++) begin
        if (i_reset_valid && (flow_r[flow].peer == i_reset_dev)) begin
          current_r[flow] <= 1'b0;
        end
      end
      if (setup_granted) begin
        current_r[r1_flow_r] <= setup_fresh;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r      <= 1'b0;
      last_port_valid_r <= 1'b0;
      o_rsv_rsp_valid   <= 1'b0;
      reserved_r        <= '0;
      for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
        flow_r[flow].valid <= 1'b0;
      end
    end else begin
      last_valid_r      <= write_entry;
      last_port_valid_r <= change_rate;
      o_rsv_rsp_valid   <= r1_valid_r && !r1_walk_r;
      if (write_entry) begin
        flow_r[r1_flow_r] <= new_entry;
      end
      if (change_rate) begin
        reserved_r[rate_port] <= rate_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_flow_r       <= r1_flow_r;
    last_entry_r      <= new_entry;
    last_port_r       <= rate_port;
    last_reserved_r   <= rate_value;
    o_rsv_rsp.flow    <= r1_req_flow_r;
    o_rsv_rsp.granted <= grant;
  end

  // ---------------------------------------------------------------------------
  // Flow status of reserved flows
  // ---------------------------------------------------------------------------

  // A new flow learns its source's current status through a refresh read of
  // the bitmap. Every bitmap commit then updates the flows it names.
  logic [FLOWS-1:0] refresh_first;
  logic             granted_new;
  flow_t            refresh_entry;

  assign granted_new = write_entry && new_entry.valid;

  // Lowest flow waiting for a refresh, one-hot
  assign refresh_first = refresh_r & (~refresh_r + 1'b1);

  assign refresh_entry = flow_at(refresh_first);

  assign o_refresh_valid = |refresh_r;
  assign o_refresh_qid   = refresh_entry.qid;
  assign o_refresh_src   = refresh_entry.peer[SRC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      refresh_r <= '0;
    end else begin
      for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
        if (i_evt_valid && flow_r[flow].valid && (flow_r[flow].qid == i_evt_qid) &&
            (flow_r[flow].peer[SRC_W-1:0] == i_evt_src)) begin
          active_r[flow] <= i_evt_on;
        end
      end
      if (i_refresh_ready) begin
        refresh_r <= refresh_r & ~refresh_first;
      end
      if (granted_new) begin
        active_r[r1_flow_r]  <= 1'b0;
        refresh_r[r1_flow_r] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Token buckets
  // ---------------------------------------------------------------------------

  // One bucket is filled per cycle, in turn, so one adder serves them all.
  // Stage 1 selects the bucket and its rate, stage 2 adds and caps. A credit
  // taken from the bucket while it is selected is taken off the registered
  // copy, and a bucket cleared for a new flow skips this fill.
  logic [ FLOW_W-1:0] fill_r;
  logic [  FLOWS-1:0] fill_sel_r;
  flow_t              fill_entry;
  logic               sel_valid_r;
  logic [ FLOW_W-1:0] sel_flow_r;
  logic [TOKEN_W-1:0] sel_tokens_r;
  logic [ RATE_W-1:0] sel_rate_r;
  logic [TOKEN_W-1:0] sel_tokens;
  logic [ FILL_W-1:0] fill_sum;
  logic [TOKEN_W-1:0] fill_value;

  // The turn is kept as a number and one-hot, for the AND-OR reads
  assign fill_entry = flow_at(fill_sel_r);

  always_comb begin
    sel_tokens = '0;
    for (int unsigned flow = 0; flow < FLOWS; flow++) begin
      sel_tokens = sel_tokens | (tokens_r[flow] & {TOKEN_W{fill_sel_r[flow]}});
    end
    if (i_consume_valid && (i_consume_flow == fill_r)) begin
      sel_tokens = {sel_tokens[TOKEN_W-1-:2] - 2'd1, sel_tokens[TOKEN_W-3:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r      <= '0;
      fill_sel_r  <= FLOWS'(1);
      sel_valid_r <= 1'b0;
    end else begin
      fill_r      <= fill_r + 1'b1;
      fill_sel_r  <= {fill_sel_r[FLOWS-2:0], fill_sel_r[FLOWS-1]};
      sel_valid_r <= fill_entry.valid && !(granted_new && (r1_flow_r == fill_r));
    end
  end

  always_ff @(posedge i_clk) begin
    sel_flow_r   <= fill_r;
    sel_tokens_r <= sel_tokens;
    sel_rate_r   <= fill_entry.rate;
  end

  assign fill_sum   = FILL_W'(sel_tokens_r) + FILL_W'(sel_rate_r);
  assign fill_value = (fill_sum > FILL_W'(TOKENS_CAP)) ? TOKENS_CAP : TOKEN_W'(fill_sum);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
        tokens_r[flow] <= '0;
      end
    end else begin
      for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
        logic [TOKEN_W-1:0] base;
        base = (sel_valid_r && (FLOW_W'(flow) == sel_flow_r) && flow_r[flow].valid) ?
               fill_value : tokens_r[flow];
        if (granted_new && (FLOW_W'(flow) == r1_flow_r)) begin
          tokens_r[flow] <= '0;
        end else if (i_consume_valid && (FLOW_W'(flow) == i_consume_flow)) begin
          tokens_r[flow] <= {base[TOKEN_W-1-:2] - 2'd1, base[TOKEN_W-3:0]};
        end else begin
          tokens_r[flow] <= base;
        end
      end
    end
  end

  always_comb begin
    o_port_ready = '0;
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      o_flow_ready[flow] = flow_r[flow].valid && active_r[flow] && (|tokens_r[flow][TOKEN_W-1-:2]);
      o_flow_qid[flow] = flow_r[flow].qid;
      o_flow_src[flow] = flow_r[flow].peer[SRC_W-1:0];
      if (o_flow_ready[flow]) begin
        o_port_ready[flow_r[flow].qid[QID_W-1-:PORT_W]] = 1'b1;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The configuration carries every unit's fields, the buffer minimum of a
  // request belongs to the ingress side, and the refresh and fill reads take
  // only some fields of an entry
  logic unused;
  assign unused = ^{i_cfg, i_rsv.min_pages, refresh_entry, fill_entry};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_consume_has_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_consume_valid |-> (tokens_r[i_consume_flow] >= TOKENS_CREDIT))
  else $error("pk_egr_sched_rsv: reserved credit issued without tokens");

  a_reserved_within_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    change_rate |-> (rate_value <= SUM_W'(i_cfg.port_rate[rate_port])))
  else $error("pk_egr_sched_rsv: reserved rate above the port rate");

  a_walk_keeps_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r1_valid_r && r1_walk_r && write_entry) |-> !current_r[r1_flow_r])
  else $error("pk_egr_sched_rsv: walk released a flow of the current session");

  a_request_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rsv_valid && i_walk_valid && o_walk_ready))
  else $error("pk_egr_sched_rsv: walk taken beside a request");
`endif

endmodule
