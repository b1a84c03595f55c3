// =============================================================================
// tb_fabric.svh : fabric-element model joining the devices
// =============================================================================

// One fabric element per link index (plane). Link l of every device attaches
// to plane l. The element is the link peer of each device: it takes cells
// against link credits, frees their buffers on arrival, queues them per
// output with the plane's skew, and sends them on with control cells first.
class fabric_model extends pkt_sink;
  scoreboard    sb;
  tb_rng        rng;
  link_endpoint ep[TB_DEVS][TB_LINKS];

  // Link state
  bit           up[TB_DEVS][TB_LINKS];
  longint       down_at[TB_DEVS][TB_LINKS];
  int           down_grace = 2000;
  longint       up_at[TB_DEVS][TB_LINKS];
  bit           fail_req[TB_DEVS][TB_LINKS];
  int           fail_len[TB_DEVS][TB_LINKS];
  bit           rst_prev[TB_DEVS];
  int           up_delay_min = 8;
  int           up_delay_max = 120;

  // Buffers are freed a random time after a cell arrives, so the credit
  // window of a link is exercised
  int           free_delay_max = 40;
  longint       free_hold_until[TB_DEVS][TB_LINKS];   // data buffers only
  int           hold_permille = 0;      // chance per cycle of holding one link's returns
  int           hold_max = 600;
  longint       free_data_due[TB_DEVS][TB_LINKS][$];
  longint       free_ctrl_due[TB_DEVS][TB_LINKS][$];

  // Skew and rate
  int           skew[TB_DEVS][TB_LINKS];
  int           jitter = 4;
  longint       last_ready[TB_DEVS][TB_LINKS];
  int           rate_num = 13;
  int           rate_den = 20;
  int           acc_tx[TB_DEVS][TB_LINKS];
  int           acc_rx[TB_DEVS][TB_LINKS];

  // Credit frames must come at least once per keepalive interval of the
  // device, give or take a frame in flight
  int           keepalive[TB_DEVS];
  int           keepalive_slack = 64;

  // Inputs sampled at the clock edge
  bit                       in_rst_n[TB_DEVS];
  bit [TB_LINKS-1:0]        in_tx_valid[TB_DEVS];
  bit [TB_LINKS-1:0][127:0] in_tx_data[TB_DEVS];

  // Driven values
  bit           tx_ready[TB_DEVS][TB_LINKS];
  bit           rx_valid[TB_DEVS][TB_LINKS];
  bit [127:0]   rx_data[TB_DEVS][TB_LINKS];

  // Reachability
  bit [127:0]   reach_sent[TB_LINKS];
  longint       reach_last[TB_LINKS];
  longint       reach_changed[TB_LINKS];
  bit           reach_dirty[TB_LINKS];
  int           reach_period = 1024;
  // A plane that hides a device leaves it out of its announcements and has
  // no route to it, so the device is reachable over its other links only
  bit           hidden[TB_DEVS][TB_LINKS];

  // Stream checkers. A stream skips a gap after stream_gap_wait cycles. A
  // test that holds cells back longer than that raises it, because a cell
  // that comes after its gap was skipped is reported as reordered.
  ctx_stream    streams[int];
  int           stream_gap_wait = 2000;

  // Fault hooks
  int           corrupt_to_dev[TB_DEVS][TB_LINKS];   // next data cells toward the device
  int           drop_ctrl[TB_DEVS][TB_LINKS];        // next control cells from the device
  bit           allow_unroutable;

  // Control cells from a device holding a message of a given type: the next
  // drop_msg[d][type] of them are dropped, and the next hold_msg_left[d][type]
  // are held back hold_msg_cycles[d][type] cycles while later cells pass
  int           drop_msg[TB_DEVS][16];
  int           hold_msg_left[TB_DEVS][16];
  int           hold_msg_cycles[TB_DEVS][16];
  frame_t       held_ctrl[$];
  int           held_link[$];
  longint       held_due[$];
  longint       msg_dropped[TB_DEVS][16];
  longint       msg_held[TB_DEVS][16];

  // A control cell from drop_off_dev holding flow status OFF for
  // (drop_off_port, drop_off_tc) is dropped while drop_off_left is above zero.
  // With drop_off_to_credit set, the dropping ends when a credit for the
  // watched VOQ passes, so that the OFF the credit provokes gets through.
  int           drop_off_dev;
  bit           drop_off_to_credit;
  int           drop_off_port;
  int           drop_off_tc;
  int           drop_off_left;
  longint       drop_off_at;
  longint       credits_at_drop;     // watched credits and OFF at the last drop
  longint       off_at_drop;

  // Control cells leave each plane toward a device at most once every
  // ctrl_gap[l] cycles
  int           ctrl_gap[TB_LINKS];

  // Watched (port, class): flow status from watch_src to watch_dst and
  // credits back
  int           watch_src;
  int           watch_dst;
  int           watch_port;
  int           watch_tc;
  longint       watch_credits;
  longint       watch_off;
  longint       watch_on;

  // Statistics
  longint       unroutable;
  longint       late_for_down;
  longint       discarded_down;
  longint       ctrl_dropped;
  longint       links_lost;
  longint       cells_corrupted;
  longint       msg_count[TB_DEVS][TB_DEVS][16];
  longint       msg_arg[TB_DEVS][TB_DEVS][16];
  longint       msg_lost[TB_DEVS][TB_DEVS][16];
  longint       msg_lost_arg[TB_DEVS][TB_DEVS][16];
  longint       credit_units_out[TB_DEVS];   // since the device's core reset

  // The same message figures over every session since the device's core
  // reset, for the counters that a new session does not restart
  longint       all_count[TB_DEVS][TB_DEVS][16];
  longint       all_arg[TB_DEVS][TB_DEVS][16];
  longint       all_lost[TB_DEVS][TB_DEVS][16];
  longint       all_lost_arg[TB_DEVS][TB_DEVS][16];

  // Credit of ended sessions that a destination may have written off,
  // indexed by destination and source: the credit it sent less the returns
  // that reached it. Peer-loss declarations are counted per pair.
  longint       write_off_bound[TB_DEVS][TB_DEVS];
  int           declared[TB_DEVS][TB_DEVS];
  // Start of each session of a pair, and of each session that a
  // declaration ended
  longint       starts[TB_DEVS][TB_DEVS][$];
  longint       ended_by_loss[TB_DEVS][TB_DEVS][$];

  // Data cells of a device that were waiting at a link when it went down
  int           cells_waiting_down[TB_DEVS];

  // One-way loss: while cut_to[s][d] is set, no plane carries a cell from s
  // to d, and the planes leave d out of the reachability they send to s
  bit           cut_to[TB_DEVS][TB_DEVS];
  longint       cut_at[TB_DEVS][TB_DEVS];   // last cycle the cut was in force
  longint       cut_dropped;

  // Lost tail: data cells of context tail_key from sequence tail_seq +
  // tail_keep on are corrupted on their way to the destination. Cells of a
  // context can reach the fabric out of order over different links.
  int           tail_key;
  int           tail_seq;
  int           tail_keep;
  int           tail_seen;
  int           tail_cut;
  int           tail_first_offset;

  // Credit counts per VOQ in the pair's session: last sent by the scheduler,
  // and last taken by the source from the cells passed on
  int           sent_count[int];
  int           credit_counts[int][$];    // counts of the latest credits
  int           taken_count[int];
  longint       taken_units[TB_DEVS][TB_DEVS];

  // Session of each pair, restarted by a Sync ack with new epochs
  bit           ack_seen[TB_DEVS][TB_DEVS];
  int           ack_epochs[TB_DEVS][TB_DEVS];
  int           tx_epoch[TB_DEVS][TB_DEVS];    // stamped on credit messages from a to b
  longint       session_start[TB_DEVS][TB_DEVS];
  int           sessions[TB_DEVS][TB_DEVS];
  // Last cycle in which a device had no link up. A peer-loss declaration
  // puts the pair's epochs back to their reset value, so the next full
  // sync can repeat the epochs of the session before it.
  longint       isolated_at[TB_DEVS];

  // Setup messages seen: source, destination, port, class, tag, argument
  bit [63:0]    setup_msgs[$];
  int           setup_src[$];
  longint       last_cell_move;   // data cells only
  longint       st_wire_packets;
  longint       st_wire_lost;

  function new(scoreboard board);
    sb = board;
    rng = new(RS_FE);
    allow_unroutable = 0;
    drop_off_left = 0;
    drop_off_to_credit = 0;
    drop_off_at = -1;
    tail_key = -1;
    watch_src = -1;
    watch_dst = -1;
    for (int l = 0; l < TB_LINKS; l++) ctrl_gap[l] = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      rst_prev[d] = 0;
      keepalive[d] = 256;
      in_rst_n[d] = 0;
      in_tx_valid[d] = '0;
      in_tx_data[d] = '0;
      for (int l = 0; l < TB_LINKS; l++) begin
        ep[d][l] = new($sformatf("fabric plane %0d, device %0d", l, d));
        up[d][l] = 0;
        down_at[d][l] = -1;
        up_at[d][l] = -1;
        fail_req[d][l] = 0;
        fail_len[d][l] = 0;
        skew[d][l] = 0;
        free_hold_until[d][l] = 0;
        last_ready[d][l] = 0;
        acc_tx[d][l] = rng.range(0, rate_den - 1);
        acc_rx[d][l] = rng.range(0, rate_den - 1);
        tx_ready[d][l] = 0;
        rx_valid[d][l] = 0;
        rx_data[d][l] = '0;
        corrupt_to_dev[d][l] = 0;
        drop_ctrl[d][l] = 0;
        hidden[d][l] = 0;
      end
      for (int e = 0; e < TB_DEVS; e++) begin
        cut_to[d][e] = 0;
        cut_at[d][e] = -1;
      end
      for (int t = 0; t < 16; t++) begin
        drop_msg[d][t] = 0;
        hold_msg_left[d][t] = 0;
        hold_msg_cycles[d][t] = 0;
        msg_dropped[d][t] = 0;
        msg_held[d][t] = 0;
      end
    end
    for (int l = 0; l < TB_LINKS; l++) begin
      reach_sent[l] = '0;
      reach_last[l] = 0;
      reach_changed[l] = -1;
      reach_dirty[l] = 0;
    end
    clear_stats();
  endfunction

  function void clear_stats();
    unroutable = 0;
    late_for_down = 0;
    discarded_down = 0;
    ctrl_dropped = 0;
    links_lost = 0;
    cells_corrupted = 0;
    cut_dropped = 0;
    last_cell_move = 0;
    st_wire_packets = 0;
    st_wire_lost = 0;
    watch_credits = 0;
    watch_off = 0;
    watch_on = 0;
    for (int a = 0; a < TB_DEVS; a++) credit_units_out[a] = 0;
    for (int a = 0; a < TB_DEVS; a++)
      for (int b = 0; b < TB_DEVS; b++) begin
        clear_pair(a, b);
        clear_all(a, b);
        clear_counts(a, b);
        ack_seen[a][b] = 0;
        sessions[a][b] = 0;
        session_start[a][b] = 0;
      end
    for (int a = 0; a < TB_DEVS; a++) begin
      isolated_at[a] = -1;
      cells_waiting_down[a] = 0;
    end
  endfunction

  function void clear_pair(int a, int b);
    for (int t = 0; t < 16; t++) begin
      msg_count[a][b][t] = 0;
      msg_arg[a][b][t] = 0;
      msg_lost[a][b][t] = 0;
      msg_lost_arg[a][b][t] = 0;
    end
  endfunction

  function void clear_all(int a, int b);
    for (int t = 0; t < 16; t++) begin
      all_count[a][b][t] = 0;
      all_arg[a][b][t] = 0;
      all_lost[a][b][t] = 0;
      all_lost_arg[a][b][t] = 0;
    end
    write_off_bound[a][b] = 0;
    declared[a][b] = 0;
    starts[a][b].delete();
    ended_by_loss[a][b].delete();
  endfunction

  // Credit counts restart with the session. A device reset alone does not
  // restart them, because the peer counts on in the old session until the
  // Sync request reaches it.
  function void clear_counts(int a, int b);
    int keys[$];
    taken_units[a][b] = 0;
    foreach (sent_count[k]) if ((k >> 12) == a && ((k >> 8) & 'hF) == b) keys.push_back(k);
    foreach (keys[i]) begin
      sent_count.delete(keys[i]);
      credit_counts.delete(keys[i]);
      taken_count.delete(keys[i]);
    end
  endfunction

  // Counters of a device restart with its core reset, and so do the
  // figures kept here to match them
  virtual function void device_reset(int d);
    int keys[$];
    foreach (streams[k])
      if ((k >> 10) == sb.dev_id[d] || ((k >> 3) & 'h7F) == sb.dev_id[d]) streams[k].device_reset();
    for (int l = 0; l < TB_LINKS; l++) begin
      if (ep[d][l].peer_id_valid)
        foreach (streams[k]) if ((k >> 10) == ep[d][l].peer_id) keys.push_back(k);
      ep[d][l].clear_stats();
    end
    foreach (keys[i]) streams.delete(keys[i]);
    credit_units_out[d] = 0;
    for (int e = 0; e < TB_DEVS; e++) begin
      clear_pair(d, e);
      clear_pair(e, d);
      clear_all(d, e);
      clear_all(e, d);
      ack_seen[d][e] = 0;
      ack_seen[e][d] = 0;
    end
  endfunction

  function void note_isolation(longint now);
    for (int d = 0; d < TB_DEVS; d++) begin
      bit any_up;
      any_up = 0;
      for (int l = 0; l < TB_LINKS; l++) any_up |= up[d][l];
      if (!any_up) isolated_at[d] = now;
      for (int e = 0; e < TB_DEVS; e++) if (cut_to[d][e]) cut_at[d][e] = now;
    end
  endfunction

  // Every plane announces again at once, so the devices see the cut in a
  // cell time
  function void set_cut(int s, int d, bit on);
    cut_to[s][d] = on;
    for (int l = 0; l < TB_LINKS; l++) reach_dirty[l] = 1;
    tb_log::note($sformatf("device %0d %s device %0d", s, on ? "no longer reaches" : "reaches again", d));
  endfunction

  function void watch_tail(int src_id, int dst_id, int tc, int keep);
    tail_key = (src_id << 10) | (dst_id << 3) | tc;
    tail_seq = streams.exists(tail_key) ? streams[tail_key].next_seq : 0;
    tail_keep = keep;
    tail_seen = 0;
    tail_cut = 0;
    tail_first_offset = -1;
  endfunction

  // A Sync ack with epochs other than the last ones of the pair starts a
  // new session, in which credits are counted afresh. A late retry is
  // answered with the same epochs and changes nothing. A pair that lost
  // every link since its last sync starts a new session even with the same
  // epochs, and its context streams start from zero.
  function void sync_ack(longint now, int a, int b, int epochs);
    bit lost;
    lost = ack_seen[a][b] && (isolated_at[a] > session_start[a][b] || isolated_at[b] > session_start[a][b] ||
                              cut_at[a][b] > session_start[a][b] || cut_at[b][a] > session_start[a][b]);
    if (ack_seen[a][b] && ack_epochs[a][b] == epochs && !lost) return;
    foreach (streams[k]) begin
      int src;
      int dst;
      src = k >> 10;
      dst = (k >> 3) & 'h7F;
      if ((src == sb.dev_id[a] && dst == sb.dev_id[b]) || (src == sb.dev_id[b] && dst == sb.dev_id[a]))
        streams[k].session_started();
    end
    if (lost && ack_epochs[a][b] == epochs)
      foreach (streams[k]) begin
        int src;
        int dst;
        src = k >> 10;
        dst = (k >> 3) & 'h7F;
        if (src == sb.dev_id[a] && dst == sb.dev_id[b]) streams[k].restart((epochs >> 2) & 3);
        if (src == sb.dev_id[b] && dst == sb.dev_id[a]) streams[k].restart(epochs & 3);
      end
    // A new session restarts the pair's sequence numbers. A stream whose
    // last cell came in an earlier session with the epoch that the new one
    // repeats (an answerer counts from 0 again after a core reset) sees no
    // epoch change, so it restarts here.
    foreach (streams[k]) begin
      int src;
      int dst;
      src = k >> 10;
      dst = (k >> 3) & 'h7F;
      if (src == sb.dev_id[a] && dst == sb.dev_id[b] && streams[k].epoch == ((epochs >> 2) & 3))
        streams[k].restart((epochs >> 2) & 3);
      if (src == sb.dev_id[b] && dst == sb.dev_id[a] && streams[k].epoch == (epochs & 3))
        streams[k].restart(epochs & 3);
    end
    // Ended session, whose outstanding credit is written off
    if (ack_seen[a][b]) begin
      write_off_bound[a][b] += msg_arg[a][b][MSG_CREDIT] * TB_CREDIT -
                               (msg_arg[b][a][MSG_CREDIT_RET] - msg_lost_arg[b][a][MSG_CREDIT_RET]);
      write_off_bound[b][a] += msg_arg[b][a][MSG_CREDIT] * TB_CREDIT -
                               (msg_arg[a][b][MSG_CREDIT_RET] - msg_lost_arg[a][b][MSG_CREDIT_RET]);
    end
    if (lost) begin
      declared[a][b]++;
      declared[b][a]++;
      ended_by_loss[a][b].push_back(session_start[a][b]);
      ended_by_loss[b][a].push_back(session_start[a][b]);
    end
    starts[a][b].push_back(now);
    starts[b][a].push_back(now);
    ack_seen[a][b] = 1;
    ack_seen[b][a] = 1;
    ack_epochs[a][b] = epochs;
    ack_epochs[b][a] = epochs;
    tx_epoch[b][a] = epochs & 3;
    tx_epoch[a][b] = (epochs >> 2) & 3;
    clear_pair(a, b);
    clear_pair(b, a);
    clear_counts(a, b);
    clear_counts(b, a);
    session_start[a][b] = now;
    session_start[b][a] = now;
    sessions[a][b]++;
    sessions[b][a]++;
    tb_log::note($sformatf("session %0d<->%0d restarted, epochs %01h", a, b, epochs));
  endfunction

  // Skew of each output link, at most max_skew cycles apart
  function void set_skew(int max_skew);
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) skew[d][l] = rng.range(0, max_skew);
    if (max_skew > 0) begin
      skew[rng.range(0, TB_DEVS - 1)][rng.range(0, TB_LINKS - 1)] = 0;
      skew[rng.range(0, TB_DEVS - 1)][rng.range(0, TB_LINKS - 1)] = max_skew;
    end
  endfunction

  function void set_depths(int d, int data_credits, int ctrl_credits);
    for (int l = 0; l < TB_LINKS; l++) begin
      ep[d][l].depth_data = data_credits;
      ep[d][l].depth_ctrl = ctrl_credits;
    end
  endfunction

  // Control class of one plane limited to one cell per gap cycles, in both
  // directions: cells toward the devices are spaced, and control buffers
  // taken from the devices are freed no faster
  function void throttle_control(int l, int gap);
    ctrl_gap[l] = gap;
    for (int d = 0; d < TB_DEVS; d++) ep[d][l].ctrl_gap = gap;
  endfunction

  function void fail_link(int d, int l, int cycles);
    fail_req[d][l] = 1;
    fail_len[d][l] = cycles;
  endfunction

  function bit link_up_mask(int d, int l);
    return up[d][l];
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  virtual function void tick(longint now);
    note_isolation(now);
    for (int d = 0; d < TB_DEVS; d++) begin
      for (int l = 0; l < TB_LINKS; l++) begin
        while (ep[d][l].ctrl_passed.size() != 0) control_passed(ep[d][l].ctrl_passed.pop_front());
        link_state(now, d, l);
        while (free_data_due[d][l].size() != 0 && free_data_due[d][l][0] <= now && now >= free_hold_until[d][l]) begin
          void'(free_data_due[d][l].pop_front());
          ep[d][l].free_data(1);
        end
        while (free_ctrl_due[d][l].size() != 0 && free_ctrl_due[d][l][0] <= now) begin
          void'(free_ctrl_due[d][l].pop_front());
          ep[d][l].free_ctrl(1);
        end
        if (up[d][l] && tx_ready[d][l] && in_tx_valid[d][l]) begin
          ep[d][l].rx_word(now, in_tx_data[d][l]);
          while (ep[d][l].rx_lost_q.size() != 0) lost_on_wire(now, ep[d][l].rx_lost_q.pop_front());
          while (ep[d][l].rx_q.size() != 0) route(now, d, l, ep[d][l].rx_q.pop_front());
        end
        if (up[d][l] && now - ep[d][l].last_credit_rx > longint'(keepalive[d] + keepalive_slack)) begin
          tb_log::error($sformatf("device %0d link %0d sent no credit frame for %0d cycles (KEEPALIVE %0d)", d, l,
                                  now - ep[d][l].last_credit_rx, keepalive[d]));
          ep[d][l].last_credit_rx = now;
        end
      end
      rst_prev[d] = in_rst_n[d];
    end

    for (int l = 0; l < TB_LINKS; l++) announce(now, l);
    if (held_ctrl.size() != 0) release_held(now);

    // Now and then one element stops returning buffers for a while, as a
    // congested output would, so the devices run out of link credit
    if (hold_permille != 0 && rng.chance(hold_permille))
      free_hold_until[rng.range(0, TB_DEVS - 1)][rng.range(0, TB_LINKS - 1)] = now + longint'(rng.range(50, hold_max));

    for (int d = 0; d < TB_DEVS; d++) begin
      for (int l = 0; l < TB_LINKS; l++) begin
        bit strobe;
        bit [127:0] word;
        acc_rx[d][l] += rate_num;
        strobe = acc_rx[d][l] >= rate_den;
        if (strobe) acc_rx[d][l] -= rate_den;
        rx_valid[d][l] = ep[d][l].tx_word(now, strobe && up[d][l], word);
        if (rx_valid[d][l]) rx_data[d][l] = word;
        acc_tx[d][l] += rate_num;
        tx_ready[d][l] = acc_tx[d][l] >= rate_den && up[d][l];
        if (acc_tx[d][l] >= rate_den) acc_tx[d][l] -= rate_den;
      end
    end

    if (now % 64 == 0) foreach (streams[k]) streams[k].poll(now);
  endfunction

  // The links of a device in core reset are held down, and come up a few
  // cycles after the reset ends. A failed link goes down between frames.
  function void link_state(longint now, int d, int l);
    if (!in_rst_n[d]) begin
      if (up[d][l]) take_down(now, d, l);
      up_at[d][l] = -1;
      return;
    end
    if (!rst_prev[d]) up_at[d][l] = now + longint'(rng.range(up_delay_min, up_delay_max));
    if (fail_req[d][l] && (!up[d][l] || !ep[d][l].busy)) begin
      fail_req[d][l] = 0;
      if (up[d][l]) take_down(now, d, l);
      up_at[d][l] = now + longint'(fail_len[d][l]);
    end
    if (!up[d][l] && up_at[d][l] >= 0 && now >= up_at[d][l]) begin
      up[d][l] = 1;
      ep[d][l].restart(now);
      last_ready[d][l] = now;
      reach_dirty[l] = 1;
      tb_log::note($sformatf("plane %0d: device %0d link up", l, d));
    end
  endfunction

  // A data cell that the device was sending or offering on the link when it
  // went down stays in the device, which must discard and count it
  function void take_down(longint now, int d, int l);
    discarded_down += longint'(ep[d][l].q_data.size() + ep[d][l].q_ctrl.size());
    if (ep[d][l].rx_pos != 0 ? int'(ep[d][l].rx_buf[7:0]) == FT_DATA
                             : in_tx_valid[d][l] && int'(in_tx_data[d][l][7:0]) == FT_DATA) begin
      cells_waiting_down[d]++;
      tb_log::note($sformatf("plane %0d: device %0d link down with a data cell waiting", l, d));
    end
    links_lost++;
    up[d][l] = 0;
    down_at[d][l] = now;
    free_data_due[d][l].delete();
    free_ctrl_due[d][l].delete();
    ep[d][l].restart(now);
    reach_dirty[l] = 1;
    tb_log::note($sformatf("plane %0d: device %0d link down", l, d));
  endfunction

  function int output_of(int l, int dst_id);
    for (int d = 0; d < TB_DEVS; d++)
      if (up[d][l] && !hidden[d][l] && ep[d][l].peer_id_fresh && ep[d][l].peer_id == dst_id) return d;
    return -1;
  endfunction

  function void route(longint now, int d, int l, frame_t f);
    int out;
    int src_id;
    src_id = ep[d][l].peer_id;
    if (f.kind == FT_REACH) begin
      tb_log::error($sformatf("device %0d sent a reachability cell on link %0d", d, l));
      return;
    end
    if (f.kind != FT_DATA && f.kind != FT_CTRL) return;

    f.src_dev = hdr_src(f.data);
    f.dst_dev = hdr_dst(f.data);
    if (!ep[d][l].peer_id_valid || f.src_dev != src_id)
      tb_log::error($sformatf("cell from source %0d on device %0d link %0d, which announced %0d", f.src_dev, d, l,
                              src_id));

    // Cells for the own id take the internal loopback, never a link
    if (f.dst_dev == f.src_dev)
      tb_log::error($sformatf("device %0d sent a cell to itself on link %0d", f.src_dev, l));
    if (f.kind == FT_DATA) last_cell_move = now;
    schedule_free(now, d, l, f.kind == FT_CTRL);
    if (f.kind == FT_DATA) begin
      stream_of(f.src_dev, f.dst_dev, hdr_tc(f.data)).add(f, now);
    end else begin
      bit off_hit;
      control_cell(now, d, f, off_hit);
      if (drop_ctrl[d][l] > 0 || (off_hit && drop_off_left > 0)) begin
        if (off_hit && drop_off_left > 0) begin
          drop_off_left--;
          drop_off_at = now;
          credits_at_drop = watch_credits;
          off_at_drop = watch_off;
          tb_log::note($sformatf("control cell from device %0d with flow status OFF dropped", d));
        end else begin
          drop_ctrl[d][l]--;
        end
        ctrl_dropped++;
        control_lost(d, f);
        return;
      end
      if (message_hook(now, d, l, f)) return;
    end
    forward(now, d, l, f);
  endfunction

  // Drops or holds back a control cell by the types of its messages
  function bit message_hook(longint now, int d, int l, frame_t f);
    for (int i = 0; i < hdr_payload(f.data) && i < 5; i++) begin
      int kind;
      kind = int'(f.data[8*(16+8*i) +: 8]);
      if (kind >= 16) continue;
      if (drop_msg[d][kind] > 0) begin
        drop_msg[d][kind]--;
        msg_dropped[d][kind]++;
        ctrl_dropped++;
        control_lost(d, f);
        tb_log::note($sformatf("control cell from device %0d with message type %0d dropped", d, kind));
        return 1;
      end
      if (hold_msg_left[d][kind] > 0) begin
        hold_msg_left[d][kind]--;
        msg_held[d][kind]++;
        held_ctrl.push_back(f);
        held_link.push_back(l);
        held_due.push_back(now + longint'(hold_msg_cycles[d][kind]));
        tb_log::note($sformatf("control cell from device %0d with message type %0d held for %0d cycles", d, kind,
                               hold_msg_cycles[d][kind]));
        return 1;
      end
    end
    return 0;
  endfunction

  // Held control cells go on once due, behind the cells that overtook them
  function void release_held(longint now);
    int i;
    i = 0;
    while (i < held_ctrl.size()) begin
      if (held_due[i] <= now) begin
        forward(now, sb.index_of(hdr_src(held_ctrl[i].data)), held_link[i], held_ctrl[i]);
        held_ctrl.delete(i);
        held_link.delete(i);
        held_due.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function void forward(longint now, int d, int l, frame_t f);
    int out;
    int to;
    to = sb.index_of(f.dst_dev);
    if (to >= 0 && cut_to[d][to]) begin
      if (f.kind == FT_CTRL) control_lost(d, f);
      cut_dropped++;
      return;
    end
    out = output_of(l, f.dst_dev);
    if (out < 0) begin
      int target;
      if (f.kind == FT_CTRL) control_lost(d, f);
      target = sb.index_of(f.dst_dev);

      // A cell already on its way when the link of its device went down, or
      // sent before its source applied the last reachability change of the
      // plane, is lost in the fabric, as it would be in a real element
      if (target >= 0 && !up[target][l] && (down_at[target][l] < 0 || now - down_at[target][l] <= down_grace)) begin
        late_for_down++;
        return;
      end
      if (target >= 0 && up[target][l] && reach_changed[l] >= 0 && now - reach_changed[l] <= down_grace) begin
        late_for_down++;
        return;
      end
      unroutable++;
      if (!allow_unroutable)
        tb_log::error($sformatf("cell from device %0d to %0d on plane %0d, which does not reach it", f.src_dev,
                                f.dst_dev, l));
      return;
    end
    f.ready = now + longint'(skew[out][l] + rng.range(0, jitter));
    if (f.ready < last_ready[out][l]) f.ready = last_ready[out][l];
    last_ready[out][l] = f.ready;
    f.corrupt = 0;
    if (f.kind == FT_DATA) begin
      if (corrupt_to_dev[out][l] > 0) begin
        corrupt_to_dev[out][l]--;
        f.corrupt = 1;
        cells_corrupted++;
      end
      if (((f.src_dev << 10) | (f.dst_dev << 3) | hdr_tc(f.data)) == tail_key) begin
        int offset;
        offset = (hdr_seq(f.data) - tail_seq + (1 << 14)) % (1 << 14);
        if (offset == 0) tail_first_offset = hdr_first(f.data);
        if (offset >= tail_keep && !f.corrupt) begin
          f.corrupt = 1;
          cells_corrupted++;
          tail_cut++;
        end
        tail_seen++;
      end
      ep[out][l].q_data.push_back(f);
    end else begin
      ep[out][l].q_ctrl.push_back(f);
    end
  endfunction

  function void schedule_free(longint now, int d, int l, bit ctrl);
    longint due;
    due = now + longint'(rng.range(0, free_delay_max));
    if (ctrl) begin
      if (free_ctrl_due[d][l].size() != 0 && due < free_ctrl_due[d][l][$] + longint'(ctrl_gap[l]))
        due = free_ctrl_due[d][l][$] + longint'(ctrl_gap[l]);
      free_ctrl_due[d][l].push_back(due);
    end else begin
      if (free_data_due[d][l].size() != 0 && due < free_data_due[d][l][$]) due = free_data_due[d][l][$];
      free_data_due[d][l].push_back(due);
    end
  endfunction

  // A data cell dropped at this end as corrupted
  function void lost_on_wire(longint now, frame_t f);
    if (f.kind == FT_DATA) stream_of(hdr_src(f.data), hdr_dst(f.data), hdr_tc(f.data)).mark_lost(hdr_seq(f.data), now);
  endfunction

  function ctx_stream stream_of(int src, int dst, int tc);
    int key;
    key = (src << 10) | (dst << 3) | tc;
    if (!streams.exists(key)) begin
      streams[key] = new($sformatf("context %0d->%0d tc %0d", src, dst, tc), src, dst, tc, this, 0);
      streams[key].gap_wait = stream_gap_wait;
      // A pair without a Sync ack since the last core reset of either device
      // restarts the packet index at its next session
      for (int a = 0; a < TB_DEVS; a++)
        for (int b = 0; b < TB_DEVS; b++)
          if (sb.dev_id[a] == src && sb.dev_id[b] == dst && a != b && !ack_seen[a][b]) streams[key].device_reset();
    end
    return streams[key];
  endfunction

  // ---------------------------------------------------------------------------
  // Control cells
  // ---------------------------------------------------------------------------

  // Credit count of a VOQ, keyed by scheduling device, source device, port
  // and class
  function int voq_key(int sched, int src, bit [63:0] m);
    return (sched << 12) | (src << 8) | (int'(m[12:8]) << 3) | int'(m[18:16]);
  endfunction

  function int count_of(bit [63:0] m);
    return int'({m[23:20], m[31:24]});
  endfunction

  function int count_ahead(int n, int from);
    return (n - from + TB_COUNT_MOD) % TB_COUNT_MOD;
  endfunction

  function void control_cell(longint now, int d, frame_t f, output bit off_hit);
    int count;
    int to;
    off_hit = 0;
    count = hdr_payload(f.data);
    to = sb.index_of(f.dst_dev);
    if (count < 1 || count > 5)
      tb_log::error($sformatf("control cell from device %0d with %0d messages", d, count));
    if (f.data[127:96] != 0)
      tb_log::error($sformatf("control cell from device %0d with reserved header bytes set", d));
    for (int i = 0; i < 5; i++) begin
      bit [63:0] m;
      int kind;
      bit has_epoch;
      bit has_count;
      longint units;
      m = f.data[8*(16+8*i) +: 64];
      if (i >= count) begin
        if (m != 0) tb_log::error($sformatf("control cell from device %0d: unused message slot %0d not zero", d, i));
        continue;
      end
      kind = int'(m[7:0]);
      if (kind < MSG_FLOW_STATUS || kind > MSG_SETTLE) begin
        tb_log::error($sformatf("control cell from device %0d: message type %0d", d, kind));
        continue;
      end

      // Reserved bits
      has_epoch = kind == MSG_CREDIT || kind == MSG_CREDIT_RET || kind == MSG_SETTLE;
      has_count = kind == MSG_CREDIT || kind == MSG_SETTLE;
      if (m[15] || (!has_epoch && m[14:13] != 0) || (!has_count && m[23:20] != 0))
        tb_log::error($sformatf("control message %0d from device %0d with reserved bits set %016h", kind, d, m));
      if (kind == MSG_CREDIT && m[63:32] > 1)
        tb_log::error($sformatf("credit from device %0d with argument %0d", d, m[63:32]));

      // Epoch of the pair's session
      if (to >= 0 && has_epoch && ack_seen[d][to] && int'(m[14:13]) != tx_epoch[d][to])
        tb_log::error($sformatf("control message %0d from device %0d to %0d with epoch %0d, the session's is %0d", kind,
                                d, to, m[14:13], tx_epoch[d][to]));

      // A credit return's argument is two's complement
      units = kind == MSG_CREDIT_RET ? longint'(signed'(m[63:32])) : longint'(m[63:32]);

      // Count continuity: a credit adds 1 to 2,047, a probe adds nothing new
      // unless credits of the same VOQ were lost inside the device, and a
      // settle is never ahead of the count the scheduler has sent
      if (to >= 0 && kind == MSG_CREDIT) begin
        int key;
        int ahead;
        key = voq_key(d, to, m);
        ahead = count_ahead(count_of(m), sent_count.exists(key) ? sent_count[key] : 0);
        // Messages of one VOQ may pass each other when the link set changes
        // (control protocol, link choice), so an older message may follow a
        // newer one. Two credits must never carry the same count.
        if (m[32] && credit_counts[key].size() != 0 && count_of(m) inside {credit_counts[key]})
          tb_log::error($sformatf("credit from device %0d to %0d for port %0d tc %0d repeats count %0d", d, to,
                                  m[12:8], m[18:16], count_of(m)));
        else if (ahead > TB_COUNT_MOD / 2 - 1 && TB_COUNT_MOD - ahead > TB_OVERTAKE_COUNTS)
          tb_log::error($sformatf("%s from device %0d to %0d for port %0d tc %0d has count %0d after count %0d",
                                  m[32] ? "credit" : "probe", d, to, m[12:8], m[18:16], count_of(m),
                                  sent_count.exists(key) ? sent_count[key] : 0));
        else if (ahead != 0 && ahead <= TB_COUNT_MOD / 2 - 1) sent_count[key] = count_of(m);
        if (m[32]) begin
          credit_counts[key].push_back(count_of(m));
          if (credit_counts[key].size() > TB_OVERTAKE_COUNTS) void'(credit_counts[key].pop_front());
        end
        units = ahead > TB_COUNT_MOD / 2 - 1 ? 0 : longint'(ahead);
      end
      if (to >= 0 && kind == MSG_SETTLE) begin
        int key;
        key = voq_key(to, d, m);
        if (count_ahead(sent_count.exists(key) ? sent_count[key] : 0, count_of(m)) > TB_COUNT_MOD / 2 - 1)
          tb_log::error($sformatf("settle from device %0d to %0d for port %0d tc %0d has count %0d, ahead of the %0d sent",
                                  d, to, m[12:8], m[18:16], count_of(m), sent_count.exists(key) ? sent_count[key] : 0));
      end

      if (to >= 0 && kind == MSG_SYNC_ACK) sync_ack(now, d, to, int'(m[35:32]));
      if (kind == MSG_CREDIT) credit_units_out[d] += units;
      if (to >= 0) begin
        msg_count[d][to][kind]++;
        msg_arg[d][to][kind] += units;
        all_count[d][to][kind]++;
        all_arg[d][to][kind] += units;
      end
      if (kind == MSG_SETUP) begin
        setup_msgs.push_back(m);
        setup_src.push_back(d);
      end
      if (kind == MSG_FLOW_STATUS && !m[19] && d == drop_off_dev && int'(m[12:8]) == drop_off_port &&
          int'(m[18:16]) == drop_off_tc)
        off_hit = 1;
      if (int'(m[12:8]) == watch_port && int'(m[18:16]) == watch_tc) begin
        if (d == watch_dst && to == watch_src && kind == MSG_CREDIT) begin
          watch_credits += units;
          if (drop_off_to_credit && units != 0) drop_off_left = 0;
        end
        if (d == watch_src && to == watch_dst && kind == MSG_FLOW_STATUS && m[19]) watch_on++;
        if (d == watch_src && to == watch_dst && kind == MSG_FLOW_STATUS && !m[19]) watch_off++;
      end
      tb_log::note($sformatf("control %0d->%0d: type %0d port %0d tc %0d on %0d epoch %0d tag %0d arg %08h", f.src_dev,
                             f.dst_dev, kind, m[12:8], m[18:16], m[19], m[14:13], m[31:24], m[63:32]));
    end
  endfunction

  // Credits a source takes from a control cell that reached it, by the
  // source's own count rule
  function void control_passed(frame_t f);
    int d;
    int to;
    d = sb.index_of(hdr_src(f.data));
    to = sb.index_of(hdr_dst(f.data));
    if (d < 0 || to < 0) return;
    for (int i = 0; i < hdr_payload(f.data) && i < 5; i++) begin
      bit [63:0] m;
      int key;
      int ahead;
      m = f.data[8*(16+8*i) +: 64];
      if (int'(m[7:0]) != MSG_CREDIT) continue;
      // A credit of an earlier session that reaches the source after the
      // Sync ack is dropped there, so it is not taken here either
      if (ack_seen[d][to] && int'(m[14:13]) != tx_epoch[d][to]) continue;
      key = voq_key(d, to, m);
      ahead = count_ahead(count_of(m), taken_count.exists(key) ? taken_count[key] : 0);
      if (ahead >= 1 && ahead <= TB_COUNT_MOD / 2 - 1) begin
        taken_count[key] = count_of(m);
        taken_units[d][to] += longint'(ahead);
      end
    end
  endfunction

  function void control_lost(int d, frame_t f);
    int to;
    to = sb.index_of(hdr_dst(f.data));
    if (to < 0) return;
    for (int i = 0; i < hdr_payload(f.data) && i < 5; i++) begin
      bit [63:0] m;
      m = f.data[8*(16+8*i) +: 64];
      if (m[7:0] < 16) begin
        longint arg;
        arg = m[7:0] == MSG_CREDIT_RET ? longint'(signed'(m[63:32])) : longint'(m[63:32]);
        msg_lost[d][to][m[7:0]]++;
        msg_lost_arg[d][to][m[7:0]] += arg;
        all_lost[d][to][m[7:0]]++;
        all_lost_arg[d][to][m[7:0]] += arg;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  function void announce(longint now, int l);
    bit [127:0] bitmap;
    bitmap = '0;
    for (int d = 0; d < TB_DEVS; d++)
      if (up[d][l] && !hidden[d][l] && ep[d][l].peer_id_fresh) bitmap[ep[d][l].peer_id] = 1'b1;
    if (bitmap == reach_sent[l] && !reach_dirty[l] && now - reach_last[l] < longint'(reach_period)) return;
    if (bitmap != reach_sent[l]) reach_changed[l] = now;
    reach_sent[l] = bitmap;
    reach_last[l] = now;
    reach_dirty[l] = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      frame_t f;
      if (!up[d][l]) continue;
      f.data = '0;
      f.data[7:0] = 8'(FT_REACH);
      f.data[15:8] = 8'd4;
      f.data[23:16] = 8'(TB_FE_ID);
      f.data[30:24] = ep[d][l].peer_id_valid ? 7'(ep[d][l].peer_id) : 7'd0;
      f.data[255:128] = bitmap;
      for (int e = 0; e < TB_DEVS; e++) if (cut_to[d][e]) f.data[128 + sb.dev_id[e]] = 1'b0;
      f.data = frame_seal(f.data, 4);
      f.words = 4;
      f.kind = FT_REACH;
      f.ready = now;
      f.corrupt = 0;
      ep[d][l].q_reach.delete();
      ep[d][l].q_reach.push_back(f);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packet sink of the stream checkers
  // ---------------------------------------------------------------------------

  virtual function void packet(wire_pkt_t p, ref byte unsigned bytes[$]);
    st_wire_packets++;
    sb.wire_packet(p);
  endfunction

  virtual function void lost(int src_dev, int dst_dev, int tc, int packets);
    st_wire_lost += longint'(packets);
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  // Once the system is quiet every link holds no cell and owes no credit
  virtual function void final_check();
    for (int d = 0; d < TB_DEVS; d++) begin
      for (int l = 0; l < TB_LINKS; l++) begin
        if (!up[d][l]) continue;
        if (ep[d][l].queued() != 0)
          tb_log::error($sformatf("plane %0d: frames still queued toward device %0d: %0d data, %0d control, %0d reach, with %0d data and %0d control credits unreturned",
                                  l, d, ep[d][l].q_data.size(), ep[d][l].q_ctrl.size(), ep[d][l].q_reach.size(),
                                  ep[d][l].data_outstanding(), ep[d][l].ctrl_outstanding()));
        if (ep[d][l].data_outstanding() != 0 || ep[d][l].ctrl_outstanding() != 0)
          tb_log::error($sformatf("plane %0d: device %0d never returned %0d data and %0d control credits", l, d,
                                  ep[d][l].data_outstanding(), ep[d][l].ctrl_outstanding()));
        if (ep[d][l].peer_data_unfreed() != 0 || ep[d][l].peer_ctrl_unfreed() != 0)
          tb_log::error($sformatf("plane %0d: device %0d counts %0d data and %0d control cells sent that never arrived",
                                  l, d, ep[d][l].peer_data_unfreed(), ep[d][l].peer_ctrl_unfreed()));
      end
    end
    foreach (streams[k]) begin
      if (streams[k].pending.size() != 0)
        tb_log::error($sformatf("%s: %0d cells wait behind sequence %0d that never came", streams[k].name,
                                streams[k].pending.size(), streams[k].next_seq));
    end
    if (unroutable != 0 && !allow_unroutable)
      tb_log::error($sformatf("%0d cells reached a plane with no way to their device", unroutable));
  endfunction
endclass
