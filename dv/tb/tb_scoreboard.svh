// =============================================================================
// tb_scoreboard.svh : expected packets and delivery checks
// =============================================================================

class exp_pkt;
  int     uid;
  int     len;
  longint hash;
  int     src;           // source device index
  int     dst;           // destination device index
  int     src_sysport;
  int     dst_id;
  int     port;
  int     tc;
  int     voq;
  int     cost;          // length plus the source's packet overhead
  longint cycle;
  bit     on_wire;
  bit     exposed;       // its source reset after it was accepted
  bit     exposed_dst;   // its destination reset after it was accepted
  bit     must;          // accepted where no drop is allowed
  bit     mc;            // a multicast replica
  int     alt;           // group rewrite: 1 old list, 2 new list, 0 not in question
  longint wire_cycle;    // when it was seen whole on the fabric
endclass

// Checks exactly-once, in-order delivery per (source system port, destination
// port, class) against the reference model's prediction. A packet passed over
// by a later one of its flow counts as dropped, and the drops are matched to
// the device counters at the end of the test.
class scoreboard;
  int        dev_id[TB_DEVS];
  exp_pkt    flows[int][$];
  exp_pkt    by_uid[int];

  // Per source device, since its last core reset
  longint    sent[TB_DEVS];
  longint    pred_deliver[TB_DEVS];      // packets, not replicas
  longint    pred_unmapped[TB_DEVS];
  longint    pred_mc_empty[TB_DEVS];
  longint    pred_oversize[TB_DEVS];
  longint    delivered_from[TB_DEVS];

  // Per destination device
  longint    delivered[TB_DEVS];
  longint    passed_over[TB_DEVS];
  longint    own_bytes[TB_DEVS];        // delivered from the device to itself
  // Packets that crossed the fabric, per destination and port: seen whole
  // on the fabric, and delivered
  longint    port_arrived[TB_DEVS][TB_PORTS];
  longint    port_delivered[TB_DEVS][TB_PORTS];

  // Per (source, destination) pair, for the credit balance
  longint    cost_delivered[TB_DEVS][TB_DEVS];
  longint    cost_missing[TB_DEVS][TB_DEVS];
  longint    wire_missing_cycle[TB_DEVS][TB_DEVS][$];   // seen whole on the fabric
  longint    wire_missing_cost[TB_DEVS][TB_DEVS][$];
  // Delivered packets with the cycle they were seen whole on the fabric
  // (or delivered, if the fabric checker had not matched them yet), so
  // that each is counted in the credit session that paid for it
  longint    delivered_cycle[TB_DEVS][TB_DEVS][$];
  longint    delivered_cost[TB_DEVS][TB_DEVS][$];
  int        delivered_voq[TB_DEVS][TB_DEVS][$];
  int        wire_missing_voq[TB_DEVS][TB_DEVS][$];
  // Missing packets never seen whole on the fabric
  longint    off_wire_missing[TB_DEVS][TB_DEVS];
  longint    off_wire_cost[TB_DEVS][TB_DEVS];
  bit        voq_used[TB_DEVS][TB_DEVS][int];
  int        voq_tail_cost[TB_DEVS][TB_DEVS][int];
  longint    pair_packets[TB_DEVS][TB_DEVS];

  longint    delivered_pair[TB_DEVS][TB_DEVS];
  longint    missed_pair[TB_DEVS][TB_DEVS];
  int        last_uid[TB_DEVS][TB_DEVS];       // of the last packet delivered, by source and destination

  // Missing packets never seen on the fabric, per source and VOQ
  longint    missed_off_wire[TB_DEVS][int];

  // Packets a source accepts toward a destination from this cycle on must
  // all be delivered
  longint    strict_from[TB_DEVS][TB_DEVS];
  int        strict_port[TB_DEVS];      // only this egress port, when not negative
  longint    strict_missed;
  bit        strict_tally;              // count strict misses rather than fail at once
  longint    strict_missed_from[TB_DEVS];

  // A reset of one device takes packets that no counter sees any more. The
  // drop balance is then allowed to miss by up to slack_hi packets, or to
  // count up to slack_lo packets that are no longer on the books.
  longint    slack_hi;
  longint    slack_lo;
  longint    exposed_delivered;
  bit        device_reset_seen;

  // Packets already delivered or passed over, which the fabric checker may
  // still meet when it waits longer at a gap than the receiver did
  int        retired[int][longint];
  longint    wire_matched;
  longint    last_delivery;
  int        next_uid;

  // Multicast: replicas predicted per packet, and whether one was delivered
  // or seen whole on the fabric, which proves that the packet was admitted
  int        mc_replicas[int];
  int        mc_src[int];
  bit        mc_seen[int];
  int        mc_missed[int][int];       // per packet and VOQ
  longint    uc_delivered[TB_DEVS];     // unicast packets, per destination
  longint    flow_delivered[int];

  // A group rewritten under traffic: packets of alt_src to alt_group taken
  // while alt_window is set may go to the old list (entry 0) or the new one
  // (entry 1), and are expected on both until one of them delivers
  bit        alt_window;
  int        alt_src;
  int        alt_group;
  int        alt_entry[2];
  int        alt_uids[$];
  int        alt_count[int][2];
  int        alt_got[int][2];

  // Latency of one watched flow, from the last beat in to the last beat out
  int        latency_flow;
  longint    latency[$];
  longint    latency_at[$];

  function new();
    next_uid = 1;
    latency_flow = -1;
    slack_hi = 0;
    slack_lo = 0;
    exposed_delivered = 0;
    device_reset_seen = 0;
    wire_matched = 0;
    last_delivery = 0;
    strict_missed = 0;
    strict_tally = 0;
    alt_window = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      clear_device(d);
      for (int e = 0; e < TB_DEVS; e++) begin
        strict_from[d][e] = 64'h7FFF_FFFF_FFFF_FFFF;
        last_uid[d][e] = 0;
      end
      strict_port[d] = -1;
      strict_missed_from[d] = 0;
    end
  endfunction

  function void clear_device(int d);
    sent[d] = 0;
    pred_deliver[d] = 0;
    pred_unmapped[d] = 0;
    pred_mc_empty[d] = 0;
    pred_oversize[d] = 0;
    delivered_from[d] = 0;
    delivered[d] = 0;
    uc_delivered[d] = 0;
    passed_over[d] = 0;
    own_bytes[d] = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      port_delivered[d][p] = 0;
      port_arrived[d][p] = 0;
    end
    for (int e = 0; e < TB_DEVS; e++) begin
      cost_delivered[d][e] = 0;
      cost_missing[d][e] = 0;
      wire_missing_cycle[d][e].delete();
      wire_missing_cost[d][e].delete();
      delivered_cycle[d][e].delete();
      delivered_cost[d][e].delete();
      delivered_voq[d][e].delete();
      wire_missing_voq[d][e].delete();
      off_wire_missing[d][e] = 0;
      off_wire_cost[d][e] = 0;
      pair_packets[d][e] = 0;
      delivered_pair[d][e] = 0;
      missed_pair[d][e] = 0;
      voq_used[d][e].delete();
      voq_tail_cost[d][e].delete();
    end
    missed_off_wire[d].delete();
  endfunction

  function int new_uid();
    next_uid++;
    return next_uid;
  endfunction

  function int index_of(int id);
    for (int d = 0; d < TB_DEVS; d++) if (dev_id[d] == id) return d;
    return -1;
  endfunction

  static function int flow_key(int src_sysport, int dst_id, int port, int tc);
    return (src_sysport << 15) | (dst_id << 8) | (port << 3) | tc;
  endfunction

  function string flow_name(int key);
    return $sformatf("flow src=%03x dst=%0d.%0d tc=%0d", key >> 15, (key >> 8) & 8'h7F, (key >> 3) & 5'h1F, key & 7);
  endfunction

  function int outstanding();
    int n;
    n = 0;
    foreach (flows[k]) n += flows[k].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  // Called when the last beat of a packet is taken
  function void ingress(int src, int uid, bit [32:0] tuser, int len, longint hash, longint now);
    int outcome;
    int count;
    sent[src]++;
    if (tuser[15] && alt_window && src == alt_src && int'(tuser[27:16]) == alt_group) begin
      ingress_alt(src, uid, tuser, len, hash, now);
      return;
    end
    outcome = pkm_dpi_predict(src, longint'(tuser), len, count);
    tb_log::note($sformatf("ingress %0d: packet %0d, %0d bytes, tuser %09h, outcome %0d", dev_id[src], uid, len, tuser,
                           outcome));
    case (outcome)
      PKM_DROP_UNMAPPED: pred_unmapped[src]++;
      PKM_DROP_MC_EMPTY: pred_mc_empty[src]++;
      PKM_DROP_OVERSIZE: pred_oversize[src]++;
      default: begin
        pred_deliver[src]++;
        if (tuser[15]) begin
          mc_replicas[uid] = count;
          mc_src[uid] = src;
        end
        for (int i = 0; i < count; i++) begin
          exp_pkt p;
          int dst_id;
          int port;
          int tc;
          int src_sysport;
          int voq;
          pkm_dpi_replica(i, dst_id, port, tc, src_sysport, voq);
          p = new();
          p.uid = uid;
          p.len = len;
          p.hash = hash;
          p.src = src;
          p.dst = index_of(dst_id);
          p.src_sysport = src_sysport;
          p.dst_id = dst_id;
          p.port = port;
          p.tc = tc;
          p.voq = voq;
          p.cost = len + (pkm_dpi_reg(src, 'h14) & 8'hFF);
          p.cycle = now;
          p.on_wire = 0;
          p.exposed = 0;
          p.exposed_dst = 0;
          p.mc = tuser[15];
          p.alt = 0;
          p.must = p.dst >= 0 && now >= strict_from[src][p.dst] && (strict_port[p.dst] < 0 || strict_port[p.dst] == port);
          if (p.dst < 0) begin
            tb_log::error($sformatf("packet %0d maps to device %0d, which is not in the system", uid, dst_id));
            continue;
          end
          flows[flow_key(src_sysport, dst_id, port, tc)].push_back(p);
          by_uid[uid] = p;
          voq_used[src][p.dst][voq] = 1;
          pair_packets[src][p.dst]++;
        end
      end
    endcase
  endfunction

  // A packet to the group being rewritten, expected on the old and on the
  // new list, each predicted by the reference model from its group entry
  function void ingress_alt(int src, int uid, bit [32:0] tuser, int len, longint hash, longint now);
    int delivers;
    delivers = 0;
    for (int v = 0; v < 2; v++) begin
      int count;
      int outcome;
      outcome = pkm_dpi_predict_with(src, longint'(tuser), len, alt_entry[v], count);
      alt_count[uid][v] = outcome == PKM_DELIVER ? count : 0;
      alt_got[uid][v] = 0;
      if (outcome != PKM_DELIVER) continue;
      delivers++;
      for (int i = 0; i < count; i++) begin
        exp_pkt p;
        int dst_id;
        int port;
        int tc;
        int src_sysport;
        int voq;
        pkm_dpi_replica(i, dst_id, port, tc, src_sysport, voq);
        p = new();
        p.uid = uid;
        p.len = len;
        p.hash = hash;
        p.src = src;
        p.dst = index_of(dst_id);
        p.src_sysport = src_sysport;
        p.dst_id = dst_id;
        p.port = port;
        p.tc = tc;
        p.voq = voq;
        p.cost = len + (pkm_dpi_reg(src, 'h14) & 8'hFF);
        p.cycle = now;
        p.on_wire = 0;
        p.exposed = 0;
        p.exposed_dst = 0;
        p.must = 0;
        p.mc = 1;
        p.alt = v + 1;
        if (p.dst < 0) begin
          tb_log::error($sformatf("packet %0d maps to device %0d, which is not in the system", uid, dst_id));
          continue;
        end
        flows[flow_key(src_sysport, dst_id, port, tc)].push_back(p);
        by_uid[uid] = p;
        voq_used[src][p.dst][voq] = 1;
        pair_packets[src][p.dst]++;
      end
    end
    if (delivers == 0) begin
      tb_log::error($sformatf("packet %0d to group %0d in the rewrite window has an empty group in both versions", uid,
                              alt_group));
      return;
    end
    pred_deliver[src]++;
    mc_src[uid] = src;
    alt_uids.push_back(uid);
  endfunction

  // Replicas beyond the first of the multicast packets of a source: lo
  // counts those of packets known to be admitted, hi those of every packet
  // that may have been
  function void mc_extra(int src, output longint lo, output longint hi);
    lo = 0;
    hi = 0;
    foreach (mc_replicas[uid]) begin
      if (mc_src[uid] != src) continue;
      if (mc_seen.exists(uid)) lo += longint'(mc_replicas[uid] - 1);
      hi += longint'(mc_replicas[uid] - 1);
    end
    foreach (alt_count[uid]) begin
      if (mc_src[uid] != src) continue;
      if (alt_got[uid][0] != 0) begin
        lo += longint'(alt_count[uid][0] - 1);
        hi += longint'(alt_count[uid][0] - 1);
      end else if (alt_got[uid][1] != 0) begin
        lo += longint'(alt_count[uid][1] - 1);
        hi += longint'(alt_count[uid][1] - 1);
      end else begin
        hi += longint'((alt_count[uid][0] > alt_count[uid][1] ? alt_count[uid][0] : alt_count[uid][1]) - 1);
      end
    end
  endfunction

  // Every packet of the rewrite window went whole to one list, and along
  // the packets in the order taken the old list gave way to the new once
  function void check_alt(output int old_list, output int new_list, output int neither);
    int last;
    old_list = 0;
    new_list = 0;
    neither = 0;
    last = 0;
    foreach (alt_uids[i]) begin
      int uid;
      int version;
      uid = alt_uids[i];
      version = 0;
      if (alt_got[uid][0] != 0 && alt_got[uid][1] != 0)
        tb_log::error($sformatf("packet %0d to group %0d went to %0d members of the old list and %0d of the new one",
                                uid, alt_group, alt_got[uid][0], alt_got[uid][1]));
      for (int v = 0; v < 2; v++) begin
        if (alt_got[uid][v] == 0) continue;
        version = v + 1;
        if (alt_got[uid][v] != alt_count[uid][v])
          tb_log::error($sformatf("packet %0d to group %0d reached %0d of the %0d members of the %s list", uid,
                                  alt_group, alt_got[uid][v], alt_count[uid][v], v == 0 ? "old" : "new"));
      end
      if (version == 1) old_list++;
      else if (version == 2) new_list++;
      else neither++;
      if (version != 0 && version < last)
        tb_log::error($sformatf("packet %0d to group %0d went to the old list after an earlier packet went to the new one",
                                uid, alt_group));
      if (version > last) last = version;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------

  function void egress(int dst, bit [19:0] tuser, int len, longint hash, int uid_field, longint now);
    int key;
    int found;
    int port;
    int tc;
    int src_sysport;
    port = int'(tuser[4:0]);
    tc = int'(tuser[7:5]);
    src_sysport = int'(tuser[19:8]);
    key = flow_key(src_sysport, dev_id[dst], port, tc);
    found = -1;
    if (flows.exists(key)) begin
      for (int i = 0; i < flows[key].size(); i++) begin
        if (flows[key][i].len == len && flows[key][i].hash == hash) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      unexpected(dst, key, len, hash, uid_field);
      return;
    end
    for (int i = 0; i < found; i++) begin
      exp_pkt p;
      p = flows[key].pop_front();
      if (p.alt != 0) continue;
      miss(p);
      passed_over[dst]++;
      tb_log::note($sformatf("%s: packet %0d (%0d bytes) passed over by a later one", flow_name(key), p.uid, p.len));
    end
    begin
      exp_pkt p;
      p = flows[key].pop_front();
      retire(p);
      tb_log::note($sformatf("egress %0d: packet %0d delivered", dev_id[dst], p.uid));
      if (p.mc) mc_seen[p.uid] = 1;
      else uc_delivered[dst]++;
      if (!flow_delivered.exists(key)) flow_delivered[key] = 0;
      flow_delivered[key]++;
      if (p.alt != 0) alt_got[p.uid][p.alt-1]++;
      by_uid.delete(p.uid);
      if (key == latency_flow) begin
        latency.push_back(now - p.cycle);
        latency_at.push_back(now);
      end
      delivered[dst]++;
      last_uid[p.src][dst] = p.uid;
      if (p.src == dst) own_bytes[dst] += longint'(p.len);
      if (p.src != dst) port_delivered[dst][port]++;
      last_delivery = now;
      if (p.exposed) exposed_delivered++;
      else begin
        delivered_from[p.src]++;
        delivered_pair[p.src][p.dst]++;
        cost_delivered[p.src][p.dst] += longint'(p.cost);
        delivered_cycle[p.src][p.dst].push_back(p.on_wire ? p.wire_cycle : now);
        delivered_cost[p.src][p.dst].push_back(longint'(p.cost));
        delivered_voq[p.src][p.dst].push_back(p.voq);
        voq_tail_cost[p.src][p.dst][p.voq] = p.cost;
      end
    end
  endfunction

  // Cost of the missing packets of a pair seen whole on the fabric from a
  // cycle on, so dequeued and paid for in the session that began then
  function longint cost_missing_wire(int src, int dst, longint from);
    longint n;
    n = 0;
    foreach (wire_missing_cycle[src][dst][i])
      if (wire_missing_cycle[src][dst][i] >= from) n += wire_missing_cost[src][dst][i];
    return n;
  endfunction

  // Cost of the delivered packets of a pair that crossed the fabric from a
  // cycle on
  function longint cost_delivered_since(int src, int dst, longint from);
    longint n;
    n = 0;
    foreach (delivered_cycle[src][dst][i])
      if (delivered_cycle[src][dst][i] >= from) n += delivered_cost[src][dst][i];
    return n;
  endfunction

  // A VOQ sends while its balance is positive, so the last packet it sent
  // in a session leaves it at most that packet's cost below zero. The sum
  // over the VOQs of a pair bounds the debt that a write-off at the end of
  // the session can cancel.
  function longint overdraft_at(int src, int dst, longint from, longint cycle);
    longint last_cycle[int];
    longint last_cost[int];
    longint n;
    foreach (delivered_cycle[src][dst][i]) begin
      int v;
      v = delivered_voq[src][dst][i];
      if (delivered_cycle[src][dst][i] < from || delivered_cycle[src][dst][i] >= cycle) continue;
      if (!last_cycle.exists(v) || delivered_cycle[src][dst][i] >= last_cycle[v]) begin
        last_cycle[v] = delivered_cycle[src][dst][i];
        last_cost[v] = delivered_cost[src][dst][i];
      end
    end
    foreach (wire_missing_cycle[src][dst][i]) begin
      int v;
      v = wire_missing_voq[src][dst][i];
      if (wire_missing_cycle[src][dst][i] < from || wire_missing_cycle[src][dst][i] >= cycle) continue;
      if (!last_cycle.exists(v) || wire_missing_cycle[src][dst][i] >= last_cycle[v]) begin
        last_cycle[v] = wire_missing_cycle[src][dst][i];
        last_cost[v] = wire_missing_cost[src][dst][i];
      end
    end
    n = 0;
    foreach (last_cost[v]) n += last_cost[v];
    return n;
  endfunction

  function void retire(exp_pkt p);
    int key;
    longint sig;
    if (p.on_wire) return;
    key = flow_key(p.src_sysport, p.dst_id, p.port, p.tc);
    sig = p.hash ^ longint'(p.len);
    if (!retired[key].exists(sig)) retired[key][sig] = 0;
    retired[key][sig]++;
  endfunction

  function void miss(exp_pkt p);
    if (p.must && strict_tally) begin
      strict_missed++;
      strict_missed_from[p.src]++;
    end else if (p.must) begin
      strict_missed++;
      tb_log::error($sformatf("packet %0d of %s, accepted at cycle %0d where every packet must arrive, was not delivered",
                              p.uid, flow_name(flow_key(p.src_sysport, p.dst_id, p.port, p.tc)), p.cycle));
    end
    if (p.mc) begin
      if (!mc_missed[p.uid].exists(p.voq)) mc_missed[p.uid][p.voq] = 0;
      mc_missed[p.uid][p.voq]++;
    end
    if (!p.on_wire) begin
      if (!missed_off_wire[p.src].exists(p.voq)) missed_off_wire[p.src][p.voq] = 0;
      missed_off_wire[p.src][p.voq]++;
    end
    retire(p);
    by_uid.delete(p.uid);
    if (p.exposed) slack_lo++;
    else if (p.exposed_dst) slack_hi++;
    else begin
      missed_pair[p.src][p.dst]++;
      cost_missing[p.src][p.dst] += longint'(p.cost);
      if (p.on_wire) begin
        wire_missing_cycle[p.src][p.dst].push_back(p.wire_cycle);
        wire_missing_cost[p.src][p.dst].push_back(longint'(p.cost));
        wire_missing_voq[p.src][p.dst].push_back(p.voq);
      end else begin
        off_wire_missing[p.src][p.dst]++;
        off_wire_cost[p.src][p.dst] += longint'(p.cost);
      end
      if (!voq_tail_cost[p.src][p.dst].exists(p.voq) || voq_tail_cost[p.src][p.dst][p.voq] < p.cost)
        voq_tail_cost[p.src][p.dst][p.voq] = p.cost;
    end
  endfunction

  function void unexpected(int dst, int key, int len, longint hash, int uid_field);
    string msg;
    if (flows.exists(key))
      foreach (flows[key][i])
        if (i < 4)
          tb_log::info($sformatf("  next expected on this flow: packet %0d, %0d bytes, hash %016h", flows[key][i].uid,
                                 flows[key][i].len, flows[key][i].hash));
    tb_log::info($sformatf("  delivered: %0d bytes, hash %016h", len, hash));
    msg = $sformatf("device %0d delivered a packet of %0d bytes on %s that matches no expected packet", dev_id[dst], len,
                    flow_name(key));
    if (len >= 4 && by_uid.exists(uid_field)) begin
      exp_pkt p;
      p = by_uid[uid_field];
      msg = {msg, $sformatf(" (its id %0d was expected on %s, %0d bytes)", uid_field,
                            flow_name(flow_key(p.src_sysport, p.dst_id, p.port, p.tc)), p.len)};
    end else if (len >= 4) begin
      msg = {msg, $sformatf(" (id field %0d: duplicate, corrupted or from before a reset)", uid_field)};
    end
    tb_log::error(msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Packets seen on the fabric
  // ---------------------------------------------------------------------------

  function void wire_packet(wire_pkt_t w);
    int key;
    key = flow_key(w.src_sysport, w.dst_dev, w.port, w.tc);
    if (flows.exists(key)) begin
      foreach (flows[key][i]) begin
        if (!flows[key][i].on_wire && flows[key][i].len == w.len && flows[key][i].hash == w.hash) begin
          if ((w.flags & 1) != int'(flows[key][i].mc))
            tb_log::error($sformatf("packet %0d of %s on the fabric has multicast flag %0d", flows[key][i].uid,
                                    flow_name(key), w.flags & 1));
          if (flows[key][i].mc) mc_seen[flows[key][i].uid] = 1;
          flows[key][i].on_wire = 1;
          flows[key][i].wire_cycle = tb_log::cycle;
          if (flows[key][i].dst >= 0) port_arrived[flows[key][i].dst][w.port]++;
          wire_matched++;
          return;
        end
      end
    end
    if (retired.exists(key) && retired[key].exists(w.hash ^ longint'(w.len)) && retired[key][w.hash ^ longint'(w.len)] > 0) begin
      retired[key][w.hash ^ longint'(w.len)]--;
      wire_matched++;
      return;
    end
    tb_log::error($sformatf("packet of %0d bytes from device %0d on the fabric matches no accepted packet of %s", w.len,
                            w.src_dev, flow_name(key)));
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // A core reset of device d clears its counters and its own state. A
  // packet from d to d is gone, and delivering it later is an error. Packets
  // between d and the other devices may still be delivered after the peers
  // synchronize again, or lost with no count, so they are excused either way
  // and the drop balance gets the matching allowance.
  function void core_reset(int d);
    int keys[$];
    device_reset_seen = 1;
    foreach (flows[k]) keys.push_back(k);
    foreach (keys[i]) begin
      exp_pkt keep[$];
      foreach (flows[keys[i]][j]) begin
        exp_pkt p;
        p = flows[keys[i]][j];
        if (p.src == d && p.dst == d) begin
          by_uid.delete(p.uid);
          continue;
        end
        if (p.src == d) p.exposed = 1;
        else if (p.dst == d) p.exposed_dst = 1;
        keep.push_back(p);
      end
      flows[keys[i]] = keep;
    end
    for (int e = 0; e < TB_DEVS; e++) begin
      if (e == d) continue;
      slack_hi += delivered_pair[e][d] + missed_pair[e][d];
      exposed_delivered += delivered_pair[d][e];
      slack_lo += missed_pair[d][e];
    end
    clear_device(d);
    begin
      int gone[$];
      foreach (mc_src[uid]) if (mc_src[uid] == d) gone.push_back(uid);
      foreach (gone[i]) begin
        mc_src.delete(gone[i]);
        mc_replicas.delete(gone[i]);
        mc_seen.delete(gone[i]);
        alt_count.delete(gone[i]);
        alt_got.delete(gone[i]);
      end
    end
    for (int e = 0; e < TB_DEVS; e++) begin
      cost_delivered[e][d] = 0;
      cost_missing[e][d] = 0;
      wire_missing_cycle[e][d].delete();
      wire_missing_cost[e][d].delete();
      delivered_cycle[e][d].delete();
      delivered_cost[e][d].delete();
      delivered_voq[e][d].delete();
      wire_missing_voq[e][d].delete();
      off_wire_missing[e][d] = 0;
      off_wire_cost[e][d] = 0;
      pair_packets[e][d] = 0;
      delivered_pair[e][d] = 0;
      missed_pair[e][d] = 0;
      voq_used[e][d].delete();
      voq_tail_cost[e][d].delete();
    end
  endfunction

  // Both devices reset together: nothing from before survives
  function void reset_all();
    flows.delete();
    by_uid.delete();
    mc_replicas.delete();
    mc_src.delete();
    mc_seen.delete();
    mc_missed.delete();
    flow_delivered.delete();
    alt_uids.delete();
    alt_count.delete();
    alt_got.delete();
    retired.delete();
    slack_hi = 0;
    slack_lo = 0;
    exposed_delivered = 0;
    device_reset_seen = 0;
    for (int d = 0; d < TB_DEVS; d++) clear_device(d);
  endfunction

  // Undelivered packets at the end, moved to the missing totals
  function longint close_books();
    longint n;
    n = 0;
    foreach (flows[k]) begin
      foreach (flows[k][i]) begin
        if (flows[k][i].alt != 0) continue;
        miss(flows[k][i]);
        n++;
      end
    end
    flows.delete();
    return n;
  endfunction
endclass
