// =============================================================================
// tb_host.svh : host ingress driver and egress monitor
// =============================================================================

// -----------------------------------------------------------------------------
// Traffic and backpressure settings
// -----------------------------------------------------------------------------

localparam int LEN_MIX   = 0;
localparam int LEN_FIXED = 1;
localparam int LEN_RANGE = 2;
localparam int LEN_CYCLE = 3;   // lengths of len_cycle in turn

class traffic_cfg;
  bit enabled           = 0;
  int remaining         = 0;      // packets left to draw, -1 for no limit
  int dests[$];                   // destination system ports
  int dest_tc[$];                 // class of each destination, if given
  int unmapped[$];                // system ports left out of the mapping table
  int unmapped_permille = 0;
  int tc_min            = 0;
  int tc_max            = 7;
  int src_port_min      = 0;
  int src_port_max      = 31;
  int len_mode          = LEN_MIX;
  int len_fixed         = 64;
  int len_min           = 1;
  int len_max           = TB_MAX_PKT;
  int gap_permille      = 300;    // idle gap after a packet
  int gap_max           = 16;
  int gap_fixed         = -1;     // idle cycles after every packet, when not negative
  int bubble_permille   = 30;     // idle cycle between beats
  bit dest_in_turn      = 0;      // destinations in turn rather than at random
  int dest_next         = 0;
  int len_cycle[$];
  int len_next          = 0;
  int mc_groups[$];               // multicast groups drawn with mc_permille
  int mc_permille       = 0;

  // Pacing at pace_num / pace_den bytes per cycle, counting pace_overhead
  // bytes of preamble and gap per packet, when pace_num is not zero
  int pace_num          = 0;
  int pace_den          = 1;
  int pace_overhead     = 20;

  function int draw_len(tb_rng rng);
    int pick;
    int len;
    case (len_mode)
      LEN_FIXED: return len_fixed;
      LEN_RANGE: return rng.range(len_min, len_max);
      LEN_CYCLE: begin
        len = len_cycle[len_next % len_cycle.size()];
        len_next++;
        return len;
      end
      default: begin
        // len_min raises the short draws, which the rate tests need
        pick = rng.range(0, 99);
        if (pick < 35) len = rng.range(1, 256);
        else if (pick < 60) len = rng.range(257, 2048);
        else if (pick < 75) len = rng.range(2049, TB_MAX_PKT);
        else if (pick < 85) len = TB_CELL_PAYLOAD * rng.range(1, 39) - 8 + rng.range(-2, 2);
        else if (pick < 95) len = 64;
        else begin
          case (rng.range(0, 3))
            0: len = 1;
            1: len = TB_MAX_PKT;
            2: len = 128;
            default: len = 129;
          endcase
        end
        if (len < len_min) len = len_min;
        if (len > TB_MAX_PKT) len = TB_MAX_PKT;
        return len;
      end
    endcase
  endfunction
endclass

class egress_cfg;
  int ready_permille = 1000;
  int stall_permille = 0;         // chance of starting a run of low tready
  int stall_max      = 0;
  int xoff_permille  = 0;         // chance per cycle of raising one port's xoff
  int xoff_min       = 16;
  int xoff_max       = 512;
  int xoff_chosen    = TB_XOFF_STARTS;
endclass

// -----------------------------------------------------------------------------
// Ingress driver
// -----------------------------------------------------------------------------

typedef struct {
  bit [32:0] tuser;
  int        len;
} directed_pkt_t;

class host_driver;
  int          idx;
  tb_rng       rng;
  traffic_cfg  cfg;
  scoreboard   sb;
  directed_pkt_t directed[$];

  // Driven values
  bit          tvalid;
  bit [1023:0] tdata;
  bit [127:0]  tkeep;
  bit          tlast;
  bit [32:0]   tuser;

  // Packet in progress
  bit          active;
  int          uid;
  int          len;
  int          beat;
  int          nbeats;
  longint      hash;
  int          gap;
  int          loaded_uid;
  int          loaded_beat;

  longint      st_packets;
  longint      st_beats;
  longint      last_move;
  longint      pace_bucket;
  longint      st_bytes;
  longint      st_last;       // cycle the last packet was taken

  function new(int dev, scoreboard board);
    idx = dev;
    sb = board;
    rng = new(RS_ING + dev);
    pace_bucket = 0;
    st_bytes = 0;
    st_last = 0;
    cfg = new();
    tvalid = 0;
    active = 0;
    gap = 0;
    loaded_uid = -1;
    st_packets = 0;
    st_beats = 0;
    last_move = 0;
  endfunction

  function bit idle();
    return !active && directed.size() == 0 && !(cfg.enabled && cfg.remaining != 0);
  endfunction

  function void push(int dst_sysport, int tc, int src_port, int len);
    directed_pkt_t p;
    p.tuser = {5'(src_port), 12'd0, 1'b0, 3'(tc), 12'(dst_sysport)};
    p.len = len;
    directed.push_back(p);
  endfunction

  function void push_mc(int group, int tc, int src_port, int len);
    directed_pkt_t p;
    p.tuser = {5'(src_port), 12'(group), 1'b1, 3'(tc), 12'd0};
    p.len = len;
    directed.push_back(p);
  endfunction

  // The core reset cut the packet in progress, so the host drops it
  function void abort();
    active = 0;
    tvalid = 0;
    gap = 0;
  endfunction

  function bit start_packet();
    if (directed.size() != 0) begin
      directed_pkt_t p;
      p = directed.pop_front();
      tuser = p.tuser;
      len = p.len;
    end else if (cfg.enabled && cfg.remaining != 0 && cfg.dests.size() != 0) begin
      int dst;
      int pick;
      int src_port;
      int tc;
      pick = -1;
      if (cfg.unmapped.size() != 0 && rng.chance(cfg.unmapped_permille))
        dst = cfg.unmapped[rng.range(0, cfg.unmapped.size() - 1)];
      else if (cfg.mc_groups.size() != 0 && rng.chance(cfg.mc_permille)) dst = -1 - cfg.mc_groups[rng.range(0, cfg.mc_groups.size() - 1)];
      else if (cfg.dest_in_turn) begin
        pick = cfg.dest_next % cfg.dests.size();
        dst = cfg.dests[pick];
        cfg.dest_next++;
      end else dst = cfg.dests[rng.range(0, cfg.dests.size() - 1)];
      src_port = rng.range(cfg.src_port_min, cfg.src_port_max);
      tc = rng.range(cfg.tc_min, cfg.tc_max);
      if (pick >= 0 && pick < cfg.dest_tc.size()) tc = cfg.dest_tc[pick];
      if (dst < 0) tuser = {5'(src_port), 12'(-1 - dst), 1'b1, 3'(tc), 12'd0};
      else tuser = {5'(src_port), 12'd0, 1'b0, 3'(tc), 12'(dst)};
      len = cfg.draw_len(rng);
      if (cfg.remaining > 0) cfg.remaining--;
    end else begin
      return 0;
    end
    if (cfg.pace_num != 0) pace_bucket -= longint'(len + cfg.pace_overhead) * longint'(cfg.pace_den);
    uid = sb.new_uid();
    hash = tb_pkt_hash(uid, len);
    beat = 0;
    nbeats = (len + TB_BEAT_BYTES - 1) / TB_BEAT_BYTES;
    active = 1;
    return 1;
  endfunction

  function void load_beat();
    int rest;
    if (loaded_uid == uid && loaded_beat == beat) return;
    tb_pkt_beat(uid, len, beat, tdata);
    rest = len - beat * TB_BEAT_BYTES;
    tkeep = (rest >= TB_BEAT_BYTES) ? '1 : (128'(1) << rest) - 128'(1);
    tlast = (beat == nbeats - 1);
    loaded_uid = uid;
    loaded_beat = beat;
  endfunction

  function void tick(longint now, bit tready);
    // The bucket holds at most one largest packet, so a stalled port does
    // not catch up later
    if (cfg.pace_num != 0) begin
      pace_bucket += longint'(cfg.pace_num);
      if (pace_bucket > longint'(TB_MAX_PKT + cfg.pace_overhead) * longint'(cfg.pace_den))
        pace_bucket = longint'(TB_MAX_PKT + cfg.pace_overhead) * longint'(cfg.pace_den);
    end
    if (tvalid && tready) begin
      st_beats++;
      last_move = now;
      if (tlast) begin
        sb.ingress(idx, uid, tuser, len, hash, now);
        st_packets++;
        st_bytes += longint'(len);
        st_last = now;
        active = 0;
        if (cfg.gap_fixed >= 0) gap = cfg.gap_fixed;
        else gap = rng.chance(cfg.gap_permille) ? rng.range(1, cfg.gap_max) : 0;
      end else begin
        beat++;
      end
    end else if (tvalid) begin
      return;
    end

    if (!active) begin
      if (gap > 0) begin
        gap--;
        tvalid = 0;
        return;
      end
      if (cfg.pace_num != 0 && pace_bucket < 0) begin
        tvalid = 0;
        return;
      end
      if (!start_packet()) begin
        tvalid = 0;
        return;
      end
    end else if (rng.chance(cfg.bubble_permille)) begin
      tvalid = 0;
      return;
    end
    load_beat();
    tvalid = 1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Egress monitor
// -----------------------------------------------------------------------------

class host_monitor;
  int          idx;
  tb_rng       rng;
  tb_rng       xoff_rng;
  egress_cfg   cfg;
  scoreboard   sb;

  // Driven values
  bit          tready;
  bit [31:0]   xoff;

  int          stall_left;
  int          xoff_left[TB_PORTS];
  longint      xoff_since[TB_PORTS];
  longint      beats_at_xoff[TB_PORTS];
  int          starts_in_xoff[TB_PORTS];
  int          forced_left[TB_PORTS];
  int          most_starts_in_xoff;

  // Packet in progress
  bit          in_pkt;
  bit          presented;
  int          len;
  bit [19:0]   tuser0;
  int          uid_field;

  longint      st_packets;
  longint      st_beats;
  longint      last_move;
  longint      st_port_bytes[TB_PORTS];
  longint      st_port_packets[TB_PORTS];
  longint      st_port_last[TB_PORTS];      // cycle the port's last packet ended

  // The same per source system port and class, keyed by tuser [19:5]
  longint      st_flow_bytes[int];
  longint      st_flow_packets[int];
  longint      st_flow_last[int];

  function new(int dev, scoreboard board);
    idx = dev;
    sb = board;
    rng = new(RS_EGR + dev);
    xoff_rng = new(RS_XOFF + dev);
    cfg = new();
    tready = 0;
    xoff = '0;
    stall_left = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      xoff_left[p] = 0;
      xoff_since[p] = 0;
      beats_at_xoff[p] = 0;
      starts_in_xoff[p] = 0;
      forced_left[p] = 0;
      st_port_bytes[p] = 0;
      st_port_packets[p] = 0;
      st_port_last[p] = 0;
    end
    in_pkt = 0;
    presented = 0;
    most_starts_in_xoff = 0;
    st_packets = 0;
    st_beats = 0;
    last_move = 0;
  endfunction

  // A packet cut by a core reset is gone
  function void abort();
    in_pkt = 0;
    presented = 0;
  endfunction

  function void release_xoff();
    xoff = '0;
    for (int p = 0; p < TB_PORTS; p++) begin
      xoff_left[p] = 0;
      forced_left[p] = 0;
    end
  endfunction

  // Holds one port in xoff for a number of cycles, over the random xoff
  function void hold_xoff(int port, int cycles, longint now);
    if (!xoff[port]) begin
      xoff_since[port] = now + 1;
      beats_at_xoff[port] = st_beats;
      starts_in_xoff[port] = 0;
    end
    xoff[port] = 1;
    forced_left[port] = cycles;
  endfunction

  function void tick(longint now, bit rst_n, bit tvalid, bit [1023:0] tdata, bit [127:0] tkeep, bit tlast,
                     bit [19:0] tuser);
    if (rst_n) begin
      if (tvalid && !in_pkt && !presented) begin
        int port;
        presented = 1;
        port = int'(tuser[4:0]);
        if (xoff[port]) begin
          starts_in_xoff[port]++;
          if (starts_in_xoff[port] > most_starts_in_xoff) most_starts_in_xoff = starts_in_xoff[port];
          if (starts_in_xoff[port] > cfg.xoff_chosen)
            tb_log::error($sformatf("device %0d started packet %0d on port %0d in xoff, raised %0d cycles and %0d beats ago",
                                    sb.dev_id[idx], starts_in_xoff[port], port, now - xoff_since[port],
                                    st_beats - beats_at_xoff[port]));
        end
      end
      if (tvalid && tready) take(now, tdata, tkeep, tlast, tuser);
    end
    next_outputs(now);
  endfunction

  function void take(longint now, bit [1023:0] tdata, bit [127:0] tkeep, bit tlast, bit [19:0] tuser);
    int nbytes;
    st_beats++;
    last_move = now;
    nbytes = $countones(tkeep);
    if (!in_pkt) begin
      in_pkt = 1;
      len = 0;
      tuser0 = tuser;
      uid_field = int'(tdata[31:0]);
      tb_hash_reset(HS_EGR + idx);
    end else if (tuser != tuser0) begin
      tb_log::error($sformatf("device %0d egress tuser changed inside a packet, %05h then %05h", sb.dev_id[idx], tuser0,
                              tuser));
    end
    tb_hash_beat(HS_EGR + idx, tdata, nbytes);
    len += nbytes;
    if (len > TB_MAX_PKT) tb_log::error($sformatf("device %0d egress packet longer than %0d bytes", sb.dev_id[idx], TB_MAX_PKT));
    if (tlast) begin
      tb_log::note($sformatf("egress %0d: %0d bytes on port %0d tc %0d from %03x", sb.dev_id[idx], len, tuser0[4:0],
                             tuser0[7:5], tuser0[19:8]));
      sb.egress(idx, tuser0, len, tb_hash_get(HS_EGR + idx), uid_field, now);
      st_packets++;
      st_port_bytes[tuser0[4:0]] += longint'(len);
      st_port_packets[tuser0[4:0]]++;
      st_port_last[tuser0[4:0]] = now;
      st_flow_bytes[int'(tuser0[19:5])] += longint'(len);
      st_flow_packets[int'(tuser0[19:5])]++;
      st_flow_last[int'(tuser0[19:5])] = now;
      in_pkt = 0;
      presented = 0;
    end
  endfunction

  function void next_outputs(longint now);
    int port;
    if (stall_left > 0) begin
      stall_left--;
      tready = 0;
    end else if (cfg.stall_permille != 0 && rng.chance(cfg.stall_permille)) begin
      stall_left = rng.range(1, cfg.stall_max);
      tready = 0;
    end else begin
      tready = (cfg.ready_permille >= 1000) ? 1'b1 : rng.chance(cfg.ready_permille);
    end

    for (int p = 0; p < TB_PORTS; p++) begin
      if (forced_left[p] > 0) begin
        forced_left[p]--;
        if (forced_left[p] == 0 && xoff_left[p] == 0) xoff[p] = 0;
      end
      if (xoff_left[p] > 0) begin
        xoff_left[p]--;
        if (xoff_left[p] == 0 && forced_left[p] == 0) xoff[p] = 0;
      end
    end
    if (cfg.xoff_permille != 0 && xoff_rng.chance(cfg.xoff_permille)) begin
      port = xoff_rng.range(0, TB_PORTS - 1);
      if (!xoff[port]) begin
        xoff[port] = 1;
        xoff_left[port] = xoff_rng.range(cfg.xoff_min, cfg.xoff_max);
        xoff_since[port] = now + 1;
        beats_at_xoff[port] = st_beats;
        starts_in_xoff[port] = 0;
      end
    end
  endfunction
endclass
