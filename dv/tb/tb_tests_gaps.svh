// =============================================================================
// tb_tests_gaps.svh : peer reset and first-cycle admission tests
// =============================================================================

class tb_gaps extends tb_perf;
  localparam int GAP_SHARED_RESERVE = 44;   // headroom of one packet plus the threshold lag
  localparam int GAP_RSV_HEADROOM   = 35;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_reset_ctx":     test_peer_reset_ctx(0, 1);
      "peer_reset_ctx_rev": test_peer_reset_ctx(1, 0);
      "reset_first_cycle":  test_reset_first_cycle();
      default:              super.run_feature(name, found);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task loss_drop_total(int d, output longint total);
    total = 0;
    for (int c = 0; c < 8; c++) begin
      int data;
      reg_read(d, C_REO_LOSS_DROP + 4 * c, data);
      total += longint'(unsigned'(data));
    end
  endtask

  task core_reset_pulse(int d);
    @(negedge ctl.clk);
    ctl.rst_n[d] = 0;
    ing[d].cfg.enabled = 0;
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    ctl.rst_n[d] = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Peer reset on one context
  // ---------------------------------------------------------------------------

  // The sender keeps one reorder context busy, one egress port and one
  // class, while the other device takes a core reset. Sequence numbers and
  // packet indexes restart at the Sync, so every packet accepted after it
  // must arrive and none may be lost to the reorder timeout.
  task test_peer_reset_ctx(int sender, int target);
    traffic_cfg cfg;
    int port;
    int tc;
    longint loss_at_sync;
    longint loss_at_end;
    int refused_at_sync;
    int refused_at_end;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    open_thresholds();
    port = ports[rng.range(0, ports.size() - 1)];
    tc = rng.range(0, 7);

    // One context, light enough that the backlog built while the peer is
    // down stays below the admission threshold
    cfg = ing[sender].cfg;
    cfg.dests.delete();
    cfg.unmapped.delete();
    cfg.dests.push_back(sysport(target, port));
    cfg.tc_min = tc;
    cfg.tc_max = tc;
    cfg.len_mode = LEN_RANGE;
    cfg.len_min = 1;
    cfg.len_max = 200;
    cfg.gap_fixed = 100;
    void'($value$plusargs("ctx_len_max=%d", cfg.len_max));
    void'($value$plusargs("ctx_gap=%d", cfg.gap_fixed));
    cfg.remaining = -1;
    cfg.enabled = 1;
    ing[target].cfg.enabled = 0;
    wait_cycles(3000 + rng.range(0, 1000));

    core_reset_pulse(target);
    first_access_after_core_reset(target);
    read_reset_figures(target);
    configure_device(target);
    open_thresholds();
    wait_synced();

    // Packets accepted while the peer was down may go out on the old
    // session's credit and die at the unsynchronized receiver, which counts
    // cells only. They join the reset allowance, and everything accepted from
    // here on must arrive.
    foreach (sb.flows[key])
      foreach (sb.flows[key][i])
        if (sb.flows[key][i].src == sender && sb.flows[key][i].dst == target) sb.flows[key][i].exposed_dst = 1;
    sb.strict_from[sender][target] = cycle;
    sb.strict_port[target] = port;
    loss_drop_total(target, loss_at_sync);
    refusals(sender, refused_at_sync);
    wait_cycles(8000);
    ing[sender].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    loss_drop_total(target, loss_at_end);
    refusals(sender, refused_at_end);
    check_eq($sformatf("device %0d REO_LOSS_DROP after the Sync", dev_id[target]), loss_at_end - loss_at_sync, 0);
    check_eq($sformatf("device %0d admission refusals after the Sync", dev_id[sender]),
             refused_at_end - refused_at_sync, 0);
    end_of_test();
    check_protocol_errors();
  endtask

  // ---------------------------------------------------------------------------
  // First cycle after a core reset
  // ---------------------------------------------------------------------------

  // An APB access and a packet wait for the first cycle after device 2's core
  // reset. The packet meets a cleared mapping table. Then one minimum takes
  // the whole shared pool, exactly at the limit that the reset free pages
  // allow, so best-effort packets are refused until it is released.
  task test_reset_first_cycle();
    int data;
    int rdata;
    bit err;
    bit completed;
    int port;
    int other;
    int tc;
    int shared;
    int reserved_voq;
    int best_effort_dst;
    int unmapped_before;
    int refused_before;
    int refused_after;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    open_thresholds();
    port = ports[0];
    other = ports[1];
    tc = rng.range(0, 7);

    // Traffic under the reset, and one packet waiting at the ingress port
    traffic(1, -1, 1, 1);
    wait_cycles(3000 + rng.range(0, 1000));
    @(negedge ctl.clk);
    ctl.rst_n[1] = 0;
    ing[1].cfg.enabled = 0;
    wait_cycles(rng.range(4, 40));
    ing[1].push(sysport(0, port), tc, 3, 200);
    @(negedge ctl.clk);
    ctl.rst_n[1] = 1;

    // The access starts in the first cycle and must complete normally
    @(posedge ctl.clk);
    @(negedge apb[1].vif.pclk);
    apb[1].access_now(1, R_TBL_ADDR, (TBL_VOQ_MIN << 16) | 5, 'hF, rdata, err, completed);
    if (!completed || err)
      tb_log::error($sformatf("device %0d: TBL_ADDR write in the first cycle after the core reset: completed=%0d pslverr=%0d",
                              dev_id[1], completed, err));
    else pkm_dpi_apb_write(1, R_TBL_ADDR, (TBL_VOQ_MIN << 16) | 5, 'hF);
    read_reset_figures(1);
    wait_drivers_idle();
    reg_read(1, C_ING_DROP_UNMAPPED, unmapped_before);
    check_eq($sformatf("device %0d ING_DROP_UNMAPPED of the first-cycle packet", dev_id[1]), unmapped_before, 1);

    // The largest new minimum the empty pool covers, and one page more
    configure_device(1);
    open_thresholds();
    wait_synced();
    shared = reset_free_pages[1] - GAP_SHARED_RESERVE;
    reserved_voq = voq_of(1, 0, port, tc);
    voq_min_write(1, reserved_voq, shared - GAP_RSV_HEADROOM + 1);
    tbl_read(1, TBL_VOQ_MIN, reserved_voq, data);
    check_eq("VOQ_MIN one page beyond the shared pool", data, 0);
    voq_min_write(1, reserved_voq, shared - GAP_RSV_HEADROOM);
    tbl_read(1, TBL_VOQ_MIN, reserved_voq, data);
    check_eq("VOQ_MIN that takes the whole shared pool", data, shared - GAP_RSV_HEADROOM);
    voq_min_write(1, voq_of(1, 0, other, tc), 1);
    tbl_read(1, TBL_VOQ_MIN, voq_of(1, 0, other, tc), data);
    check_eq("VOQ_MIN with no shared pages left", data, 0);

    // The reserved VOQ is served below its minimum, and nothing else is
    refusals(1, refused_before);
    best_effort_dst = sysport(0, other);
    for (int k = 0; k < 6; k++) ing[1].push(sysport(0, port), tc, 4, 1000);
    for (int k = 0; k < 6; k++) ing[1].push(best_effort_dst, tc, 5, 1000);
    wait_drivers_idle();
    drain();
    refusals(1, refused_after);
    check_eq("best-effort packets refused with the shared pool taken", refused_after - refused_before, 6);

    // Released, the shared pool admits again
    voq_min_write(1, reserved_voq, 0);
    wait_cycles(100);
    refusals(1, refused_before);
    for (int k = 0; k < 6; k++) ing[1].push(best_effort_dst, tc, 5, 1000);
    wait_drivers_idle();
    drain();
    refusals(1, refused_after);
    check_eq("packets refused after the release", refused_after - refused_before, 0);
    end_of_test();
  endtask
endclass
