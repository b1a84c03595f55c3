// =============================================================================
// tb_pk_ctl.sv : pk_ctl with pk_egr_sched at peer resets
// =============================================================================

module tb_pk_ctl;
  import pk_pkg::*;

  localparam build_t BUILD = BUILD_DEFAULT;
  localparam int DEVS = BUILD.devices;
  localparam int LINKS = BUILD.links;
  localparam int OWN = 1;
  localparam int PEER_A = 2;
  localparam int PEER_B = 3;
  localparam int GUARD = 1000;
  localparam int CLEAR = 256 * DEVS;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  longint now;

  always @(posedge clk) now <= now + 1;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  regs_cfg_t                   cfg;
  regs_cmd_t                   cmd;
  logic                        ctrl_out_valid;
  ctrl_cell_t                  ctrl_out;
  logic                        ctrl_in_valid;
  logic                        ctrl_in_ready;
  rx_ctrl_t                    ctrl_in;
  logic [DEVS-1:0][LINKS-1:0]  usable;
  logic                        to_sched_valid;
  logic                        to_sched_ready;
  peer_msg_t                   to_sched;
  logic                        from_sched_valid;
  logic                        from_sched_ready;
  peer_msg_t                   from_sched;
  logic                        voq_msg_ready;
  logic                        credit_to_voq_valid;
  peer_msg_t                   credit_to_voq;
  logic                        buf_rsv_valid;
  rsv_req_t                    buf_rsv;
  logic                        buf_rsp_valid;
  rsv_rsp_t                    buf_rsp;
  logic                        rate_rsv_valid;
  rsv_req_t                    rate_rsv;
  logic                        rate_rsp_valid;
  rsv_rsp_t                    rate_rsp;
  logic                        voq_rsv_valid;
  voq_rsv_t                    voq_rsv;
  logic                        setup_rsp_valid;
  rsv_rsp_t                    setup_rsp;
  logic [DEVS-1:0]             synced;
  logic [DEVS-1:0][EPOCH_W-1:0] tx_epoch;
  logic [DEVS-1:0][EPOCH_W-1:0] rx_epoch;
  logic                        peer_reset_valid;
  logic [DEV_W-1:0]            peer_reset_dev;
  ctl_stats_t                  ctl_stats;
  egr_sched_stats_t            sched_stats;

  pk_ctl #(
    .BUILD(BUILD)
  ) u_ctl (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .i_cfg               (cfg),
    .i_cmd               (cmd),
    .o_ctrl_valid        (ctrl_out_valid),
    .i_ctrl_ready        (1'b1),
    .o_ctrl              (ctrl_out),
    .i_ctrl_valid        (ctrl_in_valid),
    .o_ctrl_ready        (ctrl_in_ready),
    .i_ctrl              (ctrl_in),
    .i_usable_links      (usable),
    .i_voq_msg_valid     (1'b0),
    .o_voq_msg_ready     (voq_msg_ready),
    .i_voq_msg           ('0),
    .o_voq_msg_valid     (credit_to_voq_valid),
    .i_voq_msg_ready     (1'b1),
    .o_voq_msg           (credit_to_voq),
    .i_sched_msg_valid   (from_sched_valid),
    .o_sched_msg_ready   (from_sched_ready),
    .i_sched_msg         (from_sched),
    .o_sched_msg_valid   (to_sched_valid),
    .i_sched_msg_ready   (to_sched_ready),
    .o_sched_msg         (to_sched),
    .o_buf_rsv_valid     (buf_rsv_valid),
    .o_buf_rsv           (buf_rsv),
    .i_buf_rsv_rsp_valid (buf_rsp_valid),
    .i_buf_rsv_rsp       (buf_rsp),
    .o_rate_rsv_valid    (rate_rsv_valid),
    .o_rate_rsv          (rate_rsv),
    .i_rate_rsv_rsp_valid(rate_rsp_valid),
    .i_rate_rsv_rsp      (rate_rsp),
    .o_voq_rsv_valid     (voq_rsv_valid),
    .o_voq_rsv           (voq_rsv),
    .o_setup_rsp_valid   (setup_rsp_valid),
    .o_setup_rsp         (setup_rsp),
    .o_peer_synced       (synced),
    .o_tx_epoch          (tx_epoch),
    .o_rx_epoch          (rx_epoch),
    .o_peer_reset_valid  (peer_reset_valid),
    .o_peer_reset_dev    (peer_reset_dev),
    .o_stats             (ctl_stats)
  );

  pk_egr_sched #(
    .BUILD(BUILD)
  ) u_sched (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_cfg            (cfg),
    .i_port_occupancy ('0),
    .i_reo_free_slots ((SLOT_W + 1)'(BUILD.reo_slots)),
    .i_arrival_valid  (1'b0),
    .i_arrival        ('0),
    .i_ctl_msg_valid  (to_sched_valid),
    .o_ctl_msg_ready  (to_sched_ready),
    .i_ctl_msg        (to_sched),
    .o_credit_valid   (from_sched_valid),
    .i_credit_ready   (from_sched_ready),
    .o_credit         (from_sched),
    .i_rsv_valid      (rate_rsv_valid),
    .i_rsv            (rate_rsv),
    .o_rsv_rsp_valid  (rate_rsp_valid),
    .o_rsv_rsp        (rate_rsp),
    .i_peer_reset_valid(peer_reset_valid),
    .i_peer_reset_dev (peer_reset_dev),
    .o_stats          (sched_stats)
  );

  // ---------------------------------------------------------------------------
  // Peers
  // ---------------------------------------------------------------------------

  int errors;

  task automatic error(string text);
    errors++;
    $display("ERROR %0d: %s", now, text);
  endtask

  // Control cells of the peers, one at a time
  rx_ctrl_t cell_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_in_valid <= 1'b0;
    end else if (!ctrl_in_valid || ctrl_in_ready) begin
      ctrl_in_valid <= cell_q.size() != 0;
      if (cell_q.size() != 0) ctrl_in <= cell_q.pop_front();
    end
  end

  function automatic ctrl_msg_t message(msg_type_e kind, int port, int tc, int tag, logic [31:0] arg,
                                        bit on = 1'b0);
    ctrl_msg_t m;
    m          = '0;
    m.msg_type = kind;
    m.port     = PORT_W'(port);
    m.tc       = TC_W'(tc);
    m.tag      = TAG_W'(tag);
    m.arg      = arg;
    m.on       = on;
    return m;
  endfunction

  task automatic send_cell(int src, ctrl_msg_t msgs[$]);
    rx_ctrl_t  c;
    cell_hdr_t hdr;
    hdr               = '0;
    hdr.cell_type     = CELL_CTRL;
    hdr.words         = 8'(CTRL_CELL_WORDS);
    hdr.src_dev       = DEV_W'(src);
    hdr.dst_dev       = DEV_W'(OWN);
    hdr.payload_bytes = 8'(msgs.size());
    c                 = '0;
    c.link            = LINK_W'(src % LINKS);
    c.data[WORD_W-1:0] = hdr;
    foreach (msgs[m]) c.data[WORD_W+m*CTRL_MSG_W+:CTRL_MSG_W] = msgs[m];
    cell_q.push_back(c);
  endtask

  // Messages the device sends, by type and destination
  int        sync_requests[DEVS];
  int        sync_request_tag[DEVS];
  int        sync_acks;
  int        accepts[DEVS];
  int        refuses[DEVS];
  ctrl_msg_t own_setups[$];
  ctrl_msg_t own_releases[$];
  int        late_setups;

  always @(posedge clk) begin
    if (rst_n && ctrl_out_valid) begin
      cell_hdr_t hdr;
      hdr = cell_hdr_t'(ctrl_out.data[WORD_W-1:0]);
      for (int m = 0; m < int'(hdr.payload_bytes); m++) begin
        ctrl_msg_t msg;
        int        to;
        msg = ctrl_msg_t'(ctrl_out.data[WORD_W+m*CTRL_MSG_W+:CTRL_MSG_W]);
        to  = int'(hdr.dst_dev);

        // Byte 1 bit 7 is reserved, and so are the epoch and the high count
        // bits in the types that carry none
        if (msg.reserved_port[2] || (!msg_has_epoch(msg.msg_type) && msg.reserved_port != '0)
            || (msg.msg_type != MSG_CREDIT && msg.msg_type != MSG_CREDIT_SETTLE && msg.reserved_tc != '0)) begin
          error($sformatf("message type %0d to device %0d with reserved bits set: %016h", msg.msg_type, to, msg));
        end

        case (msg.msg_type)
          MSG_SYNC_REQ: begin
            sync_requests[to]++;
            sync_request_tag[to] = int'(msg.tag);
          end
          MSG_SYNC_ACK: sync_acks++;

          MSG_ACCEPT: accepts[to]++;
          MSG_REFUSE: refuses[to]++;

          // Every Setup of a tag leaves ahead of its first Release
          MSG_SETUP: begin
            if (to == OWN) begin
              foreach (own_releases[r]) late_setups += (own_releases[r].tag == msg.tag);
              own_setups.push_back(msg);
            end
          end
          MSG_RELEASE: if (to == OWN) own_releases.push_back(msg);
          default: ;
        endcase
      end
    end
  end

  // Link of each cell: loopback for the own device, otherwise the first
  // usable link at or after the destination modulo the link count. The
  // usable set of the last two cycles is accepted, because the choice is
  // made as the cell enters the output register.
  logic [DEVS-1:0][LINKS-1:0] usable_last;
  logic [DEVS-1:0][LINKS-1:0] usable_before;

  function automatic int first_link(logic [DEVS-1:0][LINKS-1:0] links, int dst);
    for (int step = 0; step < LINKS; step++) begin
      int link;
      link = (dst + step) % LINKS;
      if (links[dst][link]) return link;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctrl_out_valid) begin
      int dst;
      int link;
      dst  = int'(ctrl_out.dst_dev);
      link = int'(ctrl_out.link);
      if (dst == OWN) begin
        if (ctrl_out.link != LOOPBACK_LINK) error($sformatf("cell to the own device on link %0d", link));
      end else if (link != first_link(usable, dst) && link != first_link(usable_last, dst)
                   && link != first_link(usable_before, dst)) begin
        error($sformatf("cell to device %0d on link %0d, the first usable link from %0d is %0d", dst, link,
                        dst % LINKS, first_link(usable_last, dst)));
      end
    end
    usable_before <= usable_last;
    usable_last   <= usable;
  end

  // Buffer minimum answers of pk_ing_rx, two cycles after each request. A
  // release always applies and every minimum here fits.
  logic     buf_req_seen;
  rsv_req_t buf_req_last;
  int       buf_requests;
  int       buf_releases;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_req_seen  <= 1'b0;
      buf_rsp_valid <= 1'b0;
    end else begin
      buf_req_seen  <= buf_rsv_valid;
      buf_rsp_valid <= buf_req_seen;
      if (buf_rsv_valid && buf_rsv.release_flow) buf_releases++;
      else if (buf_rsv_valid) buf_requests++;
    end
    if (buf_rsv_valid) buf_req_last <= buf_rsv;
    if (buf_req_seen) begin
      buf_rsp.flow    <= buf_req_last.flow;
      buf_rsp.granted <= 1'b1;
    end
  end

  // Setup timeouts counted and flow results reported
  int       setup_timeouts;
  rsv_rsp_t setup_results[$];

  always @(posedge clk) begin
    if (rst_n && ctl_stats.setup_timeout) setup_timeouts++;
    if (rst_n && setup_rsp_valid) setup_results.push_back(setup_rsp);
  end

  // Credits that pk_egr_sched issues to each source, probes left out
  int credits[DEVS];

  always @(posedge clk) begin
    if (rst_n && from_sched_valid && from_sched_ready && from_sched.msg.arg[0]) begin
      credits[int'(from_sched.peer)]++;
    end
  end

  function automatic bit flow_held(int flow, int src);
    return u_sched.u_rsv.flow_r[flow].valid && (int'(u_sched.u_rsv.flow_r[flow].peer) == src);
  endfunction

  function automatic int flows_of(int src);
    int count;
    count = 0;
    for (int flow = 0; flow < BUILD.rsv_flows; flow++) count += flow_held(flow, src);
    return count;
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Most messages of peer A waiting toward pk_egr_sched while its loss
  // pulse is pending
  int held_at_loss;

  always @(posedge clk) begin
    if (rst_n && u_ctl.u_sync.lost_pend_r[PEER_A]) begin
      int held;
      held = 0;
      for (int i = 0; i < 2; i++) begin
        held += u_ctl.u_rx.sched_full[i] && (int'(u_ctl.u_rx.sched_slots[i].peer) == PEER_A);
      end
      if (held > held_at_loss) held_at_loss = held;
    end
  end

  // Counts that a test waits for
  typedef enum int {
    COUNT_REQUESTS,
    COUNT_ACCEPTS,
    COUNT_LOST
  } count_e;

  int lost_pulses;

  always @(posedge clk) begin
    if (rst_n && ctl_stats.peer_lost) lost_pulses++;
  end

  function automatic int count_of(count_e kind, int peer);
    case (kind)
      COUNT_REQUESTS: return sync_requests[peer];
      COUNT_ACCEPTS:  return accepts[peer];
      default:        return lost_pulses;
    endcase
  endfunction

  task automatic wait_for(string what, int limit, count_e kind, int peer, int target);
    longint start;
    start = now;
    while (count_of(kind, peer) < target && now - start < limit) @(posedge clk);
    if (count_of(kind, peer) < target) error($sformatf("no %s within %0d cycles", what, limit));
  endtask

  // Waits for the end of every walk due in pk_egr_sched
  task automatic wait_walks(int limit);
    longint start;
    start = now;
    while ((|u_sched.reset_block_r || !u_sched.init_done) && now - start < limit) @(posedge clk);
    if (|u_sched.reset_block_r) error($sformatf("peer-reset walks not ended within %0d cycles", limit));
  endtask

  // The device's request to a peer answered with an ack, and further
  // messages of the peer in the same cell behind it
  task automatic answer_request(int peer, ctrl_msg_t behind[$]);
    ctrl_msg_t msgs[$];
    wait_for($sformatf("Sync request to device %0d", peer), 20 * GUARD, COUNT_REQUESTS, peer, 1);
    msgs.push_back(message(MSG_SYNC_ACK, 0, 0, sync_request_tag[peer], 32'h0000_0005));
    foreach (behind[m]) msgs.push_back(behind[m]);
    send_cell(peer, msgs);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // The device leaves core reset and requests a session with both peers
  // while pk_egr_sched still clears its tables. Peer A puts a Setup and a
  // flow status ON behind its ack, in the cell that starts the session, so
  // pk_ctl dispatches them in the cycle of the peer-reset pulse. Both belong
  // to the new session: the Setup must be accepted, and its flow and the ON
  // must outlive the walk. Peer B then sets up flows of its own, which every
  // flow number must allow.
  task automatic test_setup_at_ack();
    ctrl_msg_t behind[$];
    ctrl_msg_t none[$];
    int        flows_before;
    behind.push_back(message(MSG_SETUP, 0, 0, 5, 32'h0000_0100));
    behind.push_back(message(MSG_FLOW_STATUS, 4, 2, 0, 32'h0, 1'b1));
    answer_request(PEER_A, behind);
    answer_request(PEER_B, none);
    run(50);
    if (u_sched.init_done) error("the sessions started after the table clear, so the case was not met");
    wait_for("Accept to peer A", 4 * GUARD, COUNT_ACCEPTS, PEER_A, 1);
    wait_walks(3 * CLEAR);
    if (flows_of(PEER_A) != 1) error($sformatf("peer A holds %0d flows after the walk, 1 set up", flows_of(PEER_A)));
    run(2000);
    if (credits[PEER_A] == 0) error("no credit for the ON that came behind the ack");

    // Every flow number must take a Setup of peer B
    flows_before = flows_of(PEER_B);
    for (int tag = 1; tag < BUILD.rsv_flows; tag++) begin
      behind.delete();
      behind.push_back(message(MSG_SETUP, 8 + tag % 8, 1, tag, 32'h0000_0010));
      send_cell(PEER_B, behind);
      run(40);
    end
    run(200);
    if (accepts[PEER_B] != BUILD.rsv_flows - 1 || flows_of(PEER_B) != flows_before + BUILD.rsv_flows - 1) begin
      error($sformatf("peer B: %0d of %0d Setups accepted, %0d flows held", accepts[PEER_B],
                      BUILD.rsv_flows - 1, flows_of(PEER_B) - flows_before));
    end
    $display("setup_at_ack: %0d Accept to peer A, %0d flow of peer A after the walk, %0d credits to peer A, %0d of %0d Setups of peer B accepted",
             accepts[PEER_A], flows_of(PEER_A), credits[PEER_A], accepts[PEER_B], BUILD.rsv_flows - 1);
  endtask

  // Peer B restarts (full sync) and its walk holds the flow-status path of
  // pk_egr_sched. Meanwhile peer A, which loses every link, sends ON
  // messages, which back up into pk_ctl, and is declared lost. Its ON
  // messages came in its ended session: none may earn credit afterwards.
  task automatic test_status_at_loss();
    ctrl_msg_t msgs[$];
    int        credits_after;

    // Peer B's request after its guard time: full sync and a walk
    run(6 * (GUARD / 4 + 1));
    msgs.push_back(message(MSG_SYNC_REQ, 0, 0, 0, 32'h0));
    send_cell(PEER_B, msgs);
    while (!(int'(u_sched.walk_state_r) == 2 && int'(u_sched.walk_dev_r) == PEER_B)) @(posedge clk);

    // Peer A loses its links, and its ON messages arrive before the
    // declaration
    for (int link = 0; link < LINKS; link++) usable[PEER_A][link] = 1'b0;
    msgs.delete();
    for (int port = 16; port < 21; port++) msgs.push_back(message(MSG_FLOW_STATUS, port, 3, 0, 32'h0, 1'b1));
    send_cell(PEER_A, msgs);
    wait_for("loss pulse of peer A", 2000, COUNT_LOST, PEER_A, 1);
    wait_walks(4 * CLEAR);
    credits_after = credits[PEER_A];
    run(4000);
    if (credits[PEER_A] != credits_after) begin
      error($sformatf("%0d credits to peer A after its walk, for ON messages of its ended session",
                      credits[PEER_A] - credits_after));
    end
    for (int port = 16; port < 21; port++) begin
      if (u_sched.u_bitmap.active_r[port*CLASSES+3]) error($sformatf("port %0d class 3 still active after the walks", port));
    end
    if (held_at_loss == 0) error("no ON message of peer A waited in pk_ctl at its declaration, so the case was not met");
    $display("status_at_loss: %0d ON messages of peer A waited in pk_ctl at its declaration, %0d credits to it after its walk",
             held_at_loss, credits[PEER_A] - credits_after);
  endtask

  // A core reset in mid-run, after which software at once asks for a flow
  // to the own device, which is synced from the first cycle. A setup
  // timeout of 8 cycles gives a setup tick every 3 cycles, so the tag
  // closes five ticks after it opens and before any answer. The Setup must
  // leave first, the timeout counts once, the minimum is released and the
  // flow is reported not granted.
  task automatic test_setup_after_reset();
    localparam int RATE      = 'h0180;
    localparam int MIN_PAGES = 6;
    localparam int VOQ_PORT  = 5;
    localparam int VOQ_TC    = 2;
    bit granted;

    // Nothing before this reset asked for a flow
    if (setup_timeouts != 0) begin
      error($sformatf("%0d setup timeouts counted without a software request", setup_timeouts));
    end
    if (buf_requests != 0) begin
      error($sformatf("%0d buffer minimum requests without a software request", buf_requests));
    end

    // Core reset
    rst_n <= 1'b0;
    cfg.setup_timeout = 16'd8;
    run(4);
    cell_q.delete();
    setup_timeouts = 0;
    buf_requests   = 0;
    buf_releases   = 0;
    setup_results.delete();
    own_setups.delete();
    own_releases.delete();
    late_setups = 0;
    rst_n <= 1'b1;

    // Request two cycles after the reset
    run(2);
    cmd.setup_valid        <= 1'b1;
    cmd.setup.release_flow <= 1'b0;
    cmd.setup.flow         <= '0;
    cmd.setup.voq          <= VOQ_W'(VOQ_PORT * CLASSES + VOQ_TC);
    cmd.setup.peer         <= DEV_W'(OWN);
    cmd.setup.rate         <= 16'(RATE);
    cmd.setup.min_pages    <= (PAGE_W + 1)'(MIN_PAGES);
    cmd.setup_port         <= PORT_W'(VOQ_PORT);
    run(1);
    cmd.setup_valid <= 1'b0;
    run(300);

    // Setup first, with the fields of the request
    if (own_setups.size() == 0) begin
      error($sformatf("no Setup left before the setup timeout, %0d Releases sent", own_releases.size()));
    end
    foreach (own_setups[m]) begin
      if (own_setups[m].port != PORT_W'(VOQ_PORT) || own_setups[m].tc != TC_W'(VOQ_TC)
          || own_setups[m].arg != {1'b0, 15'(MIN_PAGES), 16'(RATE)}) begin
        error($sformatf("Setup with port %0d class %0d argument %08h, expected %0d, %0d and %08h",
                        own_setups[m].port, own_setups[m].tc, own_setups[m].arg, VOQ_PORT, VOQ_TC,
                        {1'b0, 15'(MIN_PAGES), 16'(RATE)}));
      end
    end
    if (late_setups != 0) error($sformatf("%0d Setups left after a Release of their tag", late_setups));
    if (own_releases.size() == 0) error("no Release after the setup timeout");

    // Timeout, release of the minimum and result
    if (setup_timeouts != 1) error($sformatf("%0d setup timeouts counted, 1 expected", setup_timeouts));
    if (buf_requests != 1 || buf_releases != 1) begin
      error($sformatf("%0d buffer minimum requests and %0d releases, 1 of each expected", buf_requests,
                      buf_releases));
    end
    granted = 1'b0;
    foreach (setup_results[r]) granted |= setup_results[r].granted;
    if (setup_results.size() == 0 || granted || setup_results[$].flow != '0) begin
      error($sformatf("%0d results reported, granted %0d, expected flow 0 not granted", setup_results.size(),
                      granted));
    end
    $display("setup_after_reset: %0d Setups and %0d Releases to the own device, %0d setup timeout, %0d results",
             own_setups.size(), own_releases.size(), setup_timeouts, setup_results.size());
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n  = 1'b0;
    now    = 0;
    cmd    = '0;
    cfg    = '0;
    cfg.dev_id         = DEV_W'(OWN);
    cfg.peer_enable    = '0;
    cfg.peer_enable[OWN]    = 1'b1;
    cfg.peer_enable[PEER_A] = 1'b1;
    cfg.peer_enable[PEER_B] = 1'b1;
    cfg.sync_guard     = 16'(GUARD);
    cfg.setup_timeout  = SETUP_TIMEOUT_RESET;
    cfg.peer_loss_tick = 16'd1;
    cfg.pkt_overhead   = PKT_OVERHEAD_RESET;
    cfg.page_factor    = PAGE_FACTOR_RESET;
    cfg.settle_wait    = SETTLE_WAIT_RESET;
    for (int tc = 0; tc < CLASSES; tc++) cfg.quantum[tc] = QUANTUM_RESET;
    for (int port = 0; port < EGR_PORTS; port++) begin
      cfg.port_rate[port]       = PORT_RATE_RESET;
      cfg.pause_threshold[port] = PAUSE_THRESHOLD_RESET;
    end
    usable = '0;
    for (int link = 0; link < LINKS; link++) begin
      usable[PEER_A][link] = 1'b1;
      usable[PEER_B][link] = 1'b1;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    test_setup_at_ack();
    test_status_at_loss();
    if (sync_acks == 0) error("the device sent no Sync ack, so none was checked");
    test_setup_after_reset();

    if (errors == 0) $display("PASS pk_ctl seed=%0d", seed);
    else $display("FAIL pk_ctl: %0d errors, seed=%0d", errors, seed);
    $finish;
  end

endmodule
