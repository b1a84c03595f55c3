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

  // Per (source, destination) pair, for the credit balance
  longint    cost_delivered[TB_DEVS][TB_DEVS];
  longint    cost_missing[TB_DEVS][TB_DEVS];
  bit        voq_used[TB_DEVS][TB_DEVS][int];
  int        voq_tail_cost[TB_DEVS][TB_DEVS][int];
  longint    pair_packets[TB_DEVS][TB_DEVS];

  longint    delivered_pair[TB_DEVS][TB_DEVS];
  longint    missed_pair[TB_DEVS][TB_DEVS];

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

  function new();
    next_uid = 1;
    slack_hi = 0;
    slack_lo = 0;
    exposed_delivered = 0;
    device_reset_seen = 0;
    wire_matched = 0;
    last_delivery = 0;
    for (int d = 0; d < TB_DEVS; d++) clear_device(d);
  endfunction

  function void clear_device(int d);
    sent[d] = 0;
    pred_deliver[d] = 0;
    pred_unmapped[d] = 0;
    pred_mc_empty[d] = 0;
    pred_oversize[d] = 0;
    delivered_from[d] = 0;
    delivered[d] = 0;
    passed_over[d] = 0;
    for (int e = 0; e < TB_DEVS; e++) begin
      cost_delivered[d][e] = 0;
      cost_missing[d][e] = 0;
      pair_packets[d][e] = 0;
      delivered_pair[d][e] = 0;
      missed_pair[d][e] = 0;
      voq_used[d][e].delete();
      voq_tail_cost[d][e].delete();
    end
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
    outcome = pkm_dpi_predict(src, longint'(tuser), len, count);
    tb_log::note($sformatf("ingress %0d: packet %0d, %0d bytes, tuser %09h, outcome %0d", dev_id[src], uid, len, tuser,
                           outcome));
    case (outcome)
      PKM_DROP_UNMAPPED: pred_unmapped[src]++;
      PKM_DROP_MC_EMPTY: pred_mc_empty[src]++;
      PKM_DROP_OVERSIZE: pred_oversize[src]++;
      default: begin
        pred_deliver[src]++;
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
      miss(p);
      passed_over[dst]++;
      tb_log::note($sformatf("%s: packet %0d (%0d bytes) passed over by a later one", flow_name(key), p.uid, p.len));
    end
    begin
      exp_pkt p;
      p = flows[key].pop_front();
      retire(p);
      tb_log::note($sformatf("egress %0d: packet %0d delivered", dev_id[dst], p.uid));
      by_uid.delete(p.uid);
      delivered[dst]++;
      last_delivery = now;
      if (p.exposed) exposed_delivered++;
      else begin
        delivered_from[p.src]++;
        delivered_pair[p.src][p.dst]++;
        cost_delivered[p.src][p.dst] += longint'(p.cost);
        voq_tail_cost[p.src][p.dst][p.voq] = p.cost;
      end
    end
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
    retire(p);
    by_uid.delete(p.uid);
    if (p.exposed) slack_lo++;
    else if (p.exposed_dst) slack_hi++;
    else begin
      missed_pair[p.src][p.dst]++;
      cost_missing[p.src][p.dst] += longint'(p.cost);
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
          flows[key][i].on_wire = 1;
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
    for (int e = 0; e < TB_DEVS; e++) begin
      cost_delivered[e][d] = 0;
      cost_missing[e][d] = 0;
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
        miss(flows[k][i]);
        n++;
      end
    end
    flows.delete();
    return n;
  endfunction
endclass
