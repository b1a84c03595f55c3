// =============================================================================
// tb_tests_perf.svh : throughput, isolation and latency targets
// =============================================================================

import "DPI-C" function void pkm_dpi_share_clear();
import "DPI-C" function int pkm_dpi_share_add(input real weight, input real demand);
import "DPI-C" function void pkm_dpi_share_solve(input real capacity);
import "DPI-C" function real pkm_dpi_share(input int index);

// Egress figures of a device or a port up to the end of its last packet
typedef struct {
  longint bytes;
  longint packets;
  longint last;
} rate_tally_t;

class tb_perf extends tb_features;
  // A rate of g Gb/s at 600 MHz is 5g / 24 bytes per cycle
  localparam int PACE_DEN      = 24;
  localparam int TARGET_GBPS   = 400;
  localparam int LINE_OVERHEAD = 20;
  localparam int RSV_SLACK     = 1200;
  localparam int RSV_CLASS     = 7;
  localparam int RSV_SRC_PORT  = 9;
  localparam int ISO_PERMILLE  = 10;
  localparam int R_ALPHA       = 'h0048;
  localparam int R_QUANTUM     = 'h00C0;
  localparam int R_PAGE_FACTOR = 'h0060;

  int warmup;
  int window;
  int skew;
  string misses;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
    misses = "";
  endfunction

  virtual task run_named(string name);
    warmup = arg_int("warmup", 4000);
    window = arg_int("window", 8000);
    skew = arg_int("skew", 300);
    case (name)
      "perf_tput":      test_perf_tput();
      "perf_context":   test_perf_context();
      "perf_isolation": test_perf_isolation();
      "perf_reserved":  test_perf_reserved();
      "perf_fairness":  test_perf_fairness();
      "port_block_open": test_port_block_open();
      default:          super.run_named(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Plusargs
  // ---------------------------------------------------------------------------

  function int arg_int(string key, int fallback);
    int value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Comma-separated numbers
  function void arg_list(string key, string fallback, output int values[$]);
    string text;
    int start;
    values.delete();
    if (!$value$plusargs({key, "=%s"}, text)) text = fallback;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  // Packet lengths, 0 for the random mix
  function void arg_lens(output int lens[$]);
    arg_list("lens", "64,65,101,128,256,257,1500,9216,0", lens);
  endfunction

  function string len_name(int len);
    return len == 0 ? "mix" : $sformatf("%0d B", len);
  endfunction

  // A measured miss is recorded, and the test fails after its end checks
  function void miss(string what);
    tb_log::info({"MISS ", what});
    if (misses == "") misses = what;
  endfunction

  task finish_misses();
    if (misses != "") tb_log::error(misses);
  endtask

  // ---------------------------------------------------------------------------
  // Rates
  // ---------------------------------------------------------------------------

  // Line rate counts the preamble and gap of every packet
  function real gbps(longint bytes, longint packets, longint cycles);
    if (cycles <= 0) return 0.0;
    return real'(bytes + LINE_OVERHEAD * packets) * 4.8 / real'(cycles);
  endfunction

  function longint gcd(longint a, longint b);
    while (b != 0) begin
      longint rest;
      rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  function rate_tally_t egress_tally(int d, int port);
    rate_tally_t t;
    t.bytes = 0;
    t.packets = 0;
    t.last = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      if (port >= 0 && p != port) continue;
      t.bytes += egr[d].st_port_bytes[p];
      t.packets += egr[d].st_port_packets[p];
      if (egr[d].st_port_last[p] > t.last) t.last = egr[d].st_port_last[p];
    end
    return t;
  endfunction

  function rate_tally_t flow_tally(int d, int src_sysport, int tc);
    rate_tally_t t;
    int key;
    key = (src_sysport << 3) | tc;
    t.bytes = egr[d].st_flow_bytes.exists(key) ? egr[d].st_flow_bytes[key] : 0;
    t.packets = egr[d].st_flow_packets.exists(key) ? egr[d].st_flow_packets[key] : 0;
    t.last = egr[d].st_flow_last.exists(key) ? egr[d].st_flow_last[key] : 0;
    return t;
  endfunction

  function rate_tally_t ingress_tally(int d);
    rate_tally_t t;
    t.bytes = ing[d].st_bytes;
    t.packets = ing[d].st_packets;
    t.last = ing[d].st_last;
    return t;
  endfunction

  // Rate between the ends of two packets, so no partial packet is counted
  function real tally_rate(rate_tally_t from, rate_tally_t to);
    return gbps(to.bytes - from.bytes, to.packets - from.packets, to.last - from.last);
  endfunction

  // The ends of the window are known to one cycle each, so the target is
  // met when the bytes fill the window less two cycles
  function bit meets_target(rate_tally_t from, rate_tally_t to);
    return gbps(to.bytes - from.bytes, to.packets - from.packets, to.last - from.last - 2) >= real'(TARGET_GBPS);
  endfunction

  // One beat per cycle carries at most one packet of ceil(len / 128) beats
  function real bus_limit(int len);
    int beats;
    if (len == 0) return 0.0;
    beats = (len + TB_BEAT_BYTES - 1) / TB_BEAT_BYTES;
    return real'(len + LINE_OVERHEAD) * 4.8 / real'(beats);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The reset pause threshold lets a port hold one credit at a time. Each
  // port in use gets a share of the egress buffer instead, so it can cover
  // the page factor times its rate over the credit round trip. The device
  // check of the scheduler keeps the sum within the buffer. +threshold sets
  // the bytes directly, and +alpha the admission exponents.
  task share_egress_buffer(int d, int shares);
    int threshold;
    int alpha;
    int factor;
    threshold = int'(TB_BUILD.egr_pages) * 256 / shares;
    if (threshold > (1 << 21) - 1) threshold = (1 << 21) - 1;
    threshold = arg_int("threshold", threshold);
    foreach (ports[i]) reg_write(d, R_PAUSE_THRESHOLD + 4 * ports[i], threshold);
    if ($value$plusargs("alpha=%h", alpha)) for (int e = 0; e < TB_DEVS; e++) reg_write(e, R_ALPHA, alpha);
    if ($value$plusargs("page_factor=%h", factor)) reg_write(d, R_PAGE_FACTOR, factor);
    tb_log::info($sformatf("device %0d: PAUSE_THRESHOLD %0d bytes on ports %p, ALPHA %08h, PAGE_FACTOR %03h, PORT_RATE at reset",
                           dev_id[d], threshold, ports, pkm_dpi_reg(d, R_ALPHA), pkm_dpi_reg(d, R_PAGE_FACTOR)));
  endtask

  function void set_len(traffic_cfg cfg, int len);
    if (len == 0) begin
      cfg.len_mode = LEN_MIX;
      cfg.len_min = 64;
    end else begin
      cfg.len_mode = LEN_FIXED;
      cfg.len_fixed = len;
    end
  endfunction

  // Paced traffic to the given system ports in turn, with no gaps of its own
  function void paced(int d, int rate_gbps, int dests[$], int tc, int len);
    traffic_cfg cfg;
    cfg = ing[d].cfg;
    cfg.dests = dests;
    cfg.dest_tc.delete();
    cfg.dest_in_turn = 1;
    cfg.dest_next = 0;
    cfg.unmapped.delete();
    cfg.unmapped_permille = 0;
    cfg.tc_min = tc;
    cfg.tc_max = tc;
    cfg.src_port_min = 0;
    cfg.src_port_max = 31;
    cfg.gap_permille = 0;
    cfg.gap_fixed = -1;
    cfg.bubble_permille = 0;
    cfg.pace_num = 5 * rate_gbps;
    cfg.pace_den = PACE_DEN;
    cfg.remaining = -1;
    cfg.enabled = 1;
    set_len(cfg, len);
  endfunction

  // The scheduler issues no credit while it clears its tables after reset,
  // 256 cycles per device of the build, so traffic starts after that
  task perf_bring_up(int nports);
    longint clear_done;
    bring_up(nports, skew);
    backpressure(1000, 0, 0);
    clear_done = longint'(256 * int'(TB_BUILD.devices) + 1000);
    if (cycle < clear_done) wait_cycles(int'(clear_done - cycle));
    last_progress = cycle;
  endtask

  function void ports_of(int d, output int dests[$]);
    dests.delete();
    foreach (ports[i]) dests.push_back(sysport(d, ports[i]));
  endfunction

  // Holds the sources and waits until what they sent has arrived, so the
  // next measurement starts from empty queues
  task quiesce();
    longint deadline;
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.enabled = 0;
    deadline = cycle + longint'(window);
    while (cycle < deadline && (sb.outstanding() != 0 || cycle - sb.last_delivery < 500)) wait_cycles(50);
    for (int d = 0; d < TB_DEVS; d++) begin
      ing[d].pace_bucket = 0;
      ing[d].cfg.enabled = 1;
    end
  endtask

  task stop_traffic();
    for (int d = 0; d < TB_DEVS; d++) begin
      ing[d].cfg.remaining = 0;
      ing[d].cfg.pace_num = 0;
    end
    wait_drivers_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Throughput
  // ---------------------------------------------------------------------------

  // Both devices send at the line rate, in turn over four ports of the other
  // device (or of their own with +to_own) and at random over four classes,
  // one size after the other. Each size is measured at both host ports after
  // a warm-up. Every VOQ that holds credit is charged a largest packet at the
  // destination, so more VOQs would need more egress buffer than the reduced
  // profile has.
  //
  // With +uniform the traffic is all-to-all instead. Each device sends in
  // turn over every port and class of its destination, 256 VOQs, with every
  // register at its reset value. +to_all sends to both devices, so each
  // device's egress takes half its traffic from the peer.
  task test_perf_tput();
    int lens[$];
    bit own;
    bit all;
    bit uniform;
    string route;
    arg_lens(lens);
    own = $test$plusargs("to_own");
    uniform = $test$plusargs("uniform");
    all = uniform && $test$plusargs("to_all");
    route = all ? "to both devices" : own ? "own ports" : "to the peer";
    if (uniform) route = {"all-to-all ", route};
    perf_bring_up(uniform ? TB_PORTS : arg_int("ports", 4));
    if (!uniform) for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, arg_int("shares", 2));
    for (int d = 0; d < TB_DEVS; d++) begin
      int dests[$];
      int classes[$];
      if (uniform) begin
        for (int tc = 0; tc < 8; tc++)
          for (int p = 0; p < TB_PORTS; p++)
            for (int e = 0; e < TB_DEVS; e++) begin
              if (!all && (e == d) != own) continue;
              dests.push_back(sysport(e, p));
              classes.push_back(tc);
            end
      end else ports_of(own ? d : 1 - d, dests);
      paced(d, TARGET_GBPS, dests, 0, lens[0]);
      ing[d].cfg.tc_max = arg_int("classes", 4) - 1;
      if (uniform) ing[d].cfg.dest_tc = classes;
    end
    if (uniform)
      tb_log::info($sformatf("%s: %0d VOQs per destination device, registers at reset (PAUSE_THRESHOLD %0d bytes)",
                             route, 8 * TB_PORTS, pkm_dpi_reg(0, R_PAUSE_THRESHOLD)));
    foreach (lens[i]) begin
      rate_tally_t ing_from[TB_DEVS];
      rate_tally_t egr_from[TB_DEVS];
      if (i != 0) quiesce();
      for (int d = 0; d < TB_DEVS; d++) set_len(ing[d].cfg, lens[i]);
      wait_cycles(warmup);
      for (int d = 0; d < TB_DEVS; d++) begin
        ing_from[d] = ingress_tally(d);
        egr_from[d] = egress_tally(d, -1);
      end
      wait_cycles(window);
      for (int d = 0; d < TB_DEVS; d++) begin
        rate_tally_t ing_to;
        rate_tally_t egr_to;
        string limit;
        ing_to = ingress_tally(d);
        egr_to = egress_tally(d, -1);
        limit = "";
        if (lens[i] != 0 && bus_limit(lens[i]) < real'(TARGET_GBPS))
          limit = $sformatf(", host-bus limit %0.1f Gb/s", bus_limit(lens[i]));
        tb_log::info($sformatf("RATE throughput %s %s device %0d: ingress %0.1f Gb/s, egress %0.1f Gb/s over %0d cycles (target %0d%s)",
                               len_name(lens[i]), route, dev_id[d],
                               tally_rate(ing_from[d], ing_to), tally_rate(egr_from[d], egr_to), window, TARGET_GBPS,
                               limit));
        if (!meets_target(ing_from[d], ing_to) || !meets_target(egr_from[d], egr_to))
          miss($sformatf("%s%s at device %0d: ingress %0.1f Gb/s and egress %0.1f Gb/s, below %0d Gb/s%s",
                         len_name(lens[i]), uniform ? {" ", route} : "", dev_id[d], tally_rate(ing_from[d], ing_to),
                         tally_rate(egr_from[d], egr_to), TARGET_GBPS, limit));
      end
    end
    stop_traffic();
    drain();
    end_of_test();
    finish_misses();
  endtask

  // One source sends at the line rate to one port and class, so every
  // packet goes through one VOQ and one reorder context
  task test_perf_context();
    int lens[$];
    bit own;
    int dst;
    int port;
    int dests[$];
    arg_lens(lens);
    own = $test$plusargs("to_own");
    perf_bring_up(4);
    dst = own ? 0 : 1;
    port = ports[0];
    share_egress_buffer(dst, arg_int("shares", 1));
    dests.push_back(sysport(dst, port));
    paced(0, TARGET_GBPS, dests, 3, lens[0]);
    ing[0].cfg.src_port_min = 5;
    ing[0].cfg.src_port_max = 5;
    foreach (lens[i]) begin
      rate_tally_t ing_from;
      rate_tally_t egr_from;
      rate_tally_t ing_to;
      rate_tally_t egr_to;
      if (i != 0) quiesce();
      set_len(ing[0].cfg, lens[i]);
      wait_cycles(warmup);
      ing_from = ingress_tally(0);
      egr_from = egress_tally(dst, port);
      wait_cycles(window);
      ing_to = ingress_tally(0);
      egr_to = egress_tally(dst, port);
      tb_log::info($sformatf("RATE one context %s %s: ingress %0.1f Gb/s, egress %0.1f Gb/s over %0d cycles (target %0d)",
                             len_name(lens[i]), own ? "through the loopback" : "to the peer", tally_rate(ing_from, ing_to),
                             tally_rate(egr_from, egr_to), window, TARGET_GBPS));
      if (!meets_target(ing_from, ing_to) || !meets_target(egr_from, egr_to))
        miss($sformatf("one context %s: ingress %0.1f Gb/s and egress %0.1f Gb/s, below %0d Gb/s", len_name(lens[i]),
                       tally_rate(ing_from, ing_to), tally_rate(egr_from, egr_to), TARGET_GBPS));
    end
    stop_traffic();

    // Once idle, the VOQ holds no page, so single packets must be admitted
    begin
      int refused;
      int refused_after;
      wait_cycles(2000);
      reg_read(0, C_ING_DROP_ADMISSION, refused);
      for (int k = 0; k < 4; k++) begin
        ing[0].push(sysport(dst, port), 3, 5, 1500);
        wait_drivers_idle();
        wait_cycles(500);
      end
      reg_read(0, C_ING_DROP_ADMISSION, refused_after);
      tb_log::info($sformatf("four single packets on the idle VOQ: %0d refused at admission", refused_after - refused));
      if (refused_after != refused)
        miss($sformatf("%0d of four single packets refused at admission by the idle VOQ", refused_after - refused));
    end
    drain();
    end_of_test();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Isolation
  // ---------------------------------------------------------------------------

  // Admission refusals of each source over a window, and its free pages at
  // the end
  int iso_refused[TB_DEVS];

  task ingress_refusals(string when, bit start);
    for (int d = 0; d < TB_DEVS; d++) begin
      int refused;
      int free_pages;
      reg_read(d, C_ING_DROP_ADMISSION, refused);
      if (start) begin
        iso_refused[d] = refused;
        continue;
      end
      reg_read(d, R_FREE_PAGES, free_pages);
      tb_log::info($sformatf("RATE isolation device %0d ingress %s: %0d packets refused at admission over the window, FREE_PAGES %0d of %0d at its end",
                             dev_id[d], when, refused - iso_refused[d], free_pages, reset_free_pages[d]));
    end
  endtask

  // Both devices send paced traffic in a fixed turn of ports and lengths to
  // five ports of device 2 (+ports=N) in class 2. With +classes=N the turn
  // covers every port in classes 0 to N-1, class outer and port inner, and
  // with +to_all the ports of both devices. The first port of device 2 in the
  // turn (the first N with +held=N) is then held in xoff for good, and the
  // rate of every other port must stay within 1 % of its rate before. The
  // held ports' packets go on being offered, or with +offer_held=0 they go to
  // an unmapped port instead, so the other ports see the same stimulus either
  // way. +alpha sets ALPHA on every device.
  task test_perf_isolation();
    int rate;
    int classes;
    bit all;
    bit offer_held;
    int held[$];
    int held_count;
    string held_text;
    int dests[$];
    int dest_classes[$];
    int measured[$];
    int lens[$];
    rate_tally_t from[TB_DEVS][TB_PORTS];
    rate_tally_t to[TB_DEVS][TB_PORTS];
    real base_rate[TB_DEVS][TB_PORTS];
    rate = arg_int("rate", 200);
    classes = arg_int("classes", 0);
    all = $test$plusargs("to_all");
    offer_held = arg_int("offer_held", 1) != 0;
    perf_bring_up(arg_int("ports", 5));
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, arg_int("shares", ports.size()));

    // Turn of destinations, the held ports' device first
    measured.push_back(1);
    if (all) for (int d = 0; d < TB_DEVS; d++) if (d != 1) measured.push_back(d);
    for (int tc = 0; tc < (classes > 0 ? classes : 1); tc++)
      foreach (measured[i])
        foreach (ports[k]) begin
          dests.push_back(sysport(measured[i], ports[k]));
          dest_classes.push_back(classes > 0 ? tc : 2);
        end

    // A turn of even length would tie each entry to some of the four lengths,
    // so the lengths then move on by one entry from each turn to the next
    lens = '{64, 1500, 300, 700};
    if (dests.size() % 2 == 0) begin
      int rotated[$];
      for (int turn = 0; turn < lens.size(); turn++)
        foreach (dests[i]) rotated.push_back(lens[(i + turn) % lens.size()]);
      lens = rotated;
    end

    for (int d = 0; d < TB_DEVS; d++) begin
      paced(d, rate, dests, 2, 0);
      ing[d].cfg.dest_tc = dest_classes;
      ing[d].cfg.len_mode = LEN_CYCLE;
      ing[d].cfg.len_cycle = lens;
      ing[d].cfg.len_next = 0;
    end

    // Held ports, at least one port left open
    held_count = arg_int("held", 1);
    if (held_count < 1 || held_count >= ports.size()) begin
      tb_log::error($sformatf("+held=%0d needs 1 to %0d of the %0d ports", held_count, ports.size() - 1, ports.size()));
      return;
    end
    for (int k = 0; k < held_count; k++) held.push_back(ports[k]);
    held_text = held.size() == 1 ? "port " : "ports ";
    foreach (held[k]) held_text = {held_text, k == 0 ? "" : ",", $sformatf("%0d", held[k])};
    tb_log::info($sformatf("isolation: %0d Gb/s from each device in a turn of %0d destinations (%0d classes), %0.2f Gb/s offered to each port, held %s of device %0d %s",
                           rate, dests.size(), classes > 0 ? classes : 1,
                           real'(rate * TB_DEVS) / real'(measured.size() * ports.size()), held_text, dev_id[1],
                           offer_held ? "offered throughout" : "withdrawn at the block"));
    wait_cycles(warmup);
    ingress_refusals("before the block", 1);
    foreach (measured[i]) foreach (ports[k]) from[measured[i]][ports[k]] = egress_tally(measured[i], ports[k]);
    wait_cycles(window);
    foreach (measured[i])
      foreach (ports[k])
        base_rate[measured[i]][ports[k]] = tally_rate(from[measured[i]][ports[k]], egress_tally(measured[i], ports[k]));
    ingress_refusals("before the block", 0);

    // Block
    foreach (held[k]) egr[1].hold_xoff(held[k], 1 << 30, cycle);
    if (!offer_held)
      for (int d = 0; d < TB_DEVS; d++)
        for (int i = 0; i < ing[d].cfg.dests.size(); i++)
          foreach (held[k])
            if (ing[d].cfg.dests[i] == sysport(1, held[k])) ing[d].cfg.dests[i] = sysport(1, unused_port());
    wait_cycles(warmup);
    ingress_refusals("with the port blocked", 1);
    foreach (measured[i]) foreach (ports[k]) from[measured[i]][ports[k]] = egress_tally(measured[i], ports[k]);
    wait_cycles(window);
    foreach (measured[i]) foreach (ports[k]) to[measured[i]][ports[k]] = egress_tally(measured[i], ports[k]);
    ingress_refusals("with the port blocked", 0);
    foreach (measured[i])
      foreach (ports[k]) begin
        real blocked_rate;
        real change;
        int m;
        int p;
        bit blocked;
        m = measured[i];
        p = ports[k];
        blocked = 0;
        if (m == 1) foreach (held[h]) if (held[h] == p) blocked = 1;
        blocked_rate = tally_rate(from[m][p], to[m][p]);
        change = base_rate[m][p] > 0.0 ? (blocked_rate - base_rate[m][p]) * 100.0 / base_rate[m][p] : 100.0;
        tb_log::info($sformatf("RATE isolation device %0d port %0d%s: %0.2f Gb/s before, %0.2f Gb/s with %s blocked, change %0.2f %%",
                               dev_id[m], p, blocked ? " (blocked)" : "", base_rate[m][p], blocked_rate, held_text,
                               change));
        if (!blocked && (change >= real'(ISO_PERMILLE) / 10.0 || change <= -real'(ISO_PERMILLE) / 10.0))
          miss($sformatf("port %0d of device %0d changed from %0.2f to %0.2f Gb/s (%0.2f %%) with %s blocked", p,
                         dev_id[m], base_rate[m][p], blocked_rate, change, held_text));
      end
    egr[1].release_xoff();
    stop_traffic();
    drain();
    end_of_test();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Open ports beside a blocked port of the same device
  // ---------------------------------------------------------------------------

  // The packets of each phase carry the phase as their source port, so the
  // refusals of each phase can be counted per port at the end
  localparam int OPEN_WARMUP         = 0;
  localparam int OPEN_BEFORE         = 1;
  localparam int OPEN_SETTLE         = 2;
  localparam int OPEN_AFTER          = 3;
  localparam int OPEN_TAIL           = 4;
  localparam int OPEN_FIRST_SRC      = 31;
  localparam int OPEN_SETTLE_READS   = 4;
  localparam int OPEN_SETTLE_PERCENT = 2;
  localparam int OPEN_CARRY_PERCENT  = 97;

  int open_dests[$];
  int open_turn_at[$];

  function void open_phase(int phase);
    open_turn_at.push_back(ing[0].cfg.dest_next);
    ing[0].cfg.src_port_min = phase;
    ing[0].cfg.src_port_max = phase;
  endfunction

  function longint open_sent(int phase, int port);
    longint n;
    n = 0;
    for (int i = open_turn_at[phase]; i < open_turn_at[phase + 1]; i++)
      if (open_dests[i % open_dests.size()] == sysport(0, port)) n++;
    return n;
  endfunction

  function longint open_delivered(int phase, int port);
    longint n;
    n = 0;
    for (int tc = 0; tc < 8; tc++) begin
      int key;
      key = scoreboard::flow_key(sysport(0, phase), dev_id[0], port, tc);
      if (sb.flow_delivered.exists(key)) n += sb.flow_delivered[key];
    end
    return n;
  endfunction

  function string open_role(int k, int held);
    if (k < held) return "blocked";
    return "open";
  endfunction

  // Bytes between two tallies, with the preamble and gap of every packet
  function longint line_bytes(rate_tally_t from, rate_tally_t to);
    return to.bytes - from.bytes + longint'(LINE_OVERHEAD) * (to.packets - from.packets);
  endfunction

  // Device 1 sends +len-byte packets (64) at +rate Gb/s (200) to four of its
  // own ports in a fixed turn of +split packets per port (7,1,1,1), one port
  // after the other, with the classes 0 to 7 in turn over every packet. The
  // pause thresholds are a quarter of the egress buffer per port, ALPHA is
  // set by +alpha, and every other register stays at reset. The load starts
  // once a first packet has been delivered. After +warmup cycles each port's
  // bytes are counted over +window cycles, and then the first +held ports
  // of the turn (1) go into xoff for good under the same load. FREE_PAGES
  // is read every +settle_step cycles (2,000). Once four reads in a row lie
  // within 2 % of the buffer while admission refuses packets, or after
  // +settle_max cycles (100,000) as a miss, the bytes are counted over a
  // second window. Every open port must carry within 1 % of its bytes before
  // the block, and none of the packets sent to an open port in the second
  // window may be refused. Bytes count 20 of preamble and gap per packet.
  task test_port_block_open();
    int rate;
    int len;
    int held;
    int settle_step;
    int settle_max;
    int split[$];
    int turn[$];
    int classes[$];
    int total;
    int entries;
    int free_reads[$];
    int free_pages[2];
    int admission[4];
    int refusing;
    bit settled;
    longint load_at;
    longint block_at;
    longint settle_cycles;
    longint mark;
    string held_text;
    rate_tally_t from[TB_PORTS];
    longint bytes_before[TB_PORTS];
    longint bytes_after[TB_PORTS];

    rate = arg_int("rate", 200);
    len = arg_int("len", 64);
    held = arg_int("held", 1);
    settle_step = arg_int("settle_step", 2000);
    settle_max = arg_int("settle_max", 100000);
    arg_list("split", "7,1,1,1", split);
    if (held < 1 || held >= split.size()) begin
      tb_log::error($sformatf("+held=%0d needs 1 to %0d of the %0d ports of +split", held, split.size() - 1,
                              split.size()));
      return;
    end

    perf_bring_up(split.size());
    share_egress_buffer(0, split.size());

    // Turn of ports, repeated until the classes line up again
    total = 0;
    foreach (split[k]) begin
      for (int n = 0; n < split[k]; n++) turn.push_back(sysport(0, ports[k]));
      total += split[k];
    end
    entries = int'(longint'(total) * 8 / gcd(total, 8));
    open_dests.delete();
    for (int i = 0; i < entries; i++) begin
      open_dests.push_back(turn[i % total]);
      classes.push_back(i % 8);
    end
    held_text = held == 1 ? "port " : "ports ";
    for (int k = 0; k < held; k++) held_text = {held_text, k == 0 ? "" : ",", $sformatf("%0d", ports[k])};
    if (held == 1) held_text = {held_text, " was"};
    else held_text = {held_text, " were"};

    // First packet
    ing[0].push(sysport(0, ports[held]), 0, OPEN_FIRST_SRC, len);
    wait_drivers_idle();
    wait_delivered(20000);

    // Load
    open_turn_at.delete();
    paced(0, rate, open_dests, 0, len);
    ing[0].cfg.dest_tc = classes;
    open_phase(OPEN_WARMUP);
    load_at = cycle;
    foreach (split[k])
      tb_log::info($sformatf("port block: port %0d of device %0d (%s) offered %0.2f Gb/s in %0d of every %0d packets",
                             ports[k], dev_id[0], open_role(k, held), real'(rate * split[k]) / real'(total), split[k],
                             total));
    wait_cycles(warmup);

    // Window before the block
    open_phase(OPEN_BEFORE);
    mark = cycle;
    foreach (ports[k]) from[ports[k]] = egress_tally(0, ports[k]);
    reg_read(0, C_ING_DROP_ADMISSION, admission[0]);
    wait_cycles(window - int'(cycle - mark));
    foreach (ports[k]) bytes_before[ports[k]] = line_bytes(from[ports[k]], egress_tally(0, ports[k]));

    // Block
    open_phase(OPEN_SETTLE);
    block_at = cycle;
    for (int k = 0; k < held; k++) egr[0].hold_xoff(ports[k], 1 << 30, cycle);
    reg_read(0, C_ING_DROP_ADMISSION, admission[1]);
    reg_read(0, R_FREE_PAGES, free_pages[0]);
    tb_log::info($sformatf("port block: %s held in xoff from cycle %0d of the load, FREE_PAGES %0d of %0d, ING_DROP_ADMISSION up by %0d in the first window",
                           held_text, block_at - load_at, free_pages[0], reset_free_pages[0],
                           admission[1] - admission[0]));

    // FREE_PAGES settles. The egress buffer takes the blocked ports' packets
    // first, so FREE_PAGES can stay level for a long time before their VOQs
    // fill, and it counts as settled only while admission refuses packets.
    settled = 0;
    refusing = admission[1];
    while (!settled && cycle - block_at < longint'(settle_max)) begin
      int free_now;
      int refused_now;
      int low;
      int high;
      wait_cycles(settle_step);
      reg_read(0, R_FREE_PAGES, free_now);
      reg_read(0, C_ING_DROP_ADMISSION, refused_now);
      free_reads.push_back(free_now);
      tb_log::info($sformatf("port block: FREE_PAGES %0d at %0d cycles after the block, ING_DROP_ADMISSION up by %0d",
                             free_now, cycle - block_at, refused_now - refusing));
      if (free_reads.size() < OPEN_SETTLE_READS || refused_now == refusing) begin
        refusing = refused_now;
        continue;
      end
      refusing = refused_now;
      low = free_now;
      high = free_now;
      for (int i = free_reads.size() - OPEN_SETTLE_READS; i < free_reads.size(); i++) begin
        if (free_reads[i] < low) low = free_reads[i];
        if (free_reads[i] > high) high = free_reads[i];
      end
      settled = (high - low) * 100 <= OPEN_SETTLE_PERCENT * reset_free_pages[0];
    end
    settle_cycles = cycle - block_at;
    free_pages[1] = free_reads.size() != 0 ? free_reads[free_reads.size() - 1] : free_pages[0];
    if (!settled)
      miss($sformatf("FREE_PAGES of device %0d did not settle with packets refused within %0d cycles after %s blocked (reads %p)",
                     dev_id[0], settle_max, held_text, free_reads));

    // Window after the block
    open_phase(OPEN_AFTER);
    mark = cycle;
    foreach (ports[k]) from[ports[k]] = egress_tally(0, ports[k]);
    reg_read(0, C_ING_DROP_ADMISSION, admission[2]);
    wait_cycles(window - int'(cycle - mark));
    foreach (ports[k]) bytes_after[ports[k]] = line_bytes(from[ports[k]], egress_tally(0, ports[k]));
    open_phase(OPEN_TAIL);
    reg_read(0, C_ING_DROP_ADMISSION, admission[3]);
    begin
      int free_end;
      reg_read(0, R_FREE_PAGES, free_end);
      tb_log::info($sformatf("port block: second window from %0d cycles after the block, FREE_PAGES %0d there and %0d at its end, ING_DROP_ADMISSION up by %0d in it",
                             settle_cycles, free_pages[1], free_end, admission[3] - admission[2]));
    end

    // Bytes of the open ports
    foreach (ports[k]) begin
      real change;
      int p;
      p = ports[k];
      change = bytes_before[p] > 0 ? real'(bytes_after[p] - bytes_before[p]) * 100.0 / real'(bytes_before[p]) : -100.0;
      tb_log::info($sformatf("RATE port block port %0d (%s): %0d bytes in %0d cycles before, %0d after, change %0.2f %%",
                             p, open_role(k, held), bytes_before[p], window, bytes_after[p], change));
      if (k >= held && (change >= 1.0 || change <= -1.0))
        miss($sformatf("open port %0d of device %0d carried %0d bytes in %0d cycles after %s blocked against %0d before (%0.2f %%), FREE_PAGES %0d of %0d, ING_DROP_ADMISSION up by %0d in the window",
                       p, dev_id[0], bytes_after[p], window, held_text, bytes_before[p], change, free_pages[1],
                       reset_free_pages[0], admission[3] - admission[2]));
    end

    // Every packet has arrived or been refused once the holds are lifted
    stop_traffic();
    open_turn_at.push_back(ing[0].cfg.dest_next);
    egr[0].release_xoff();
    drain();
    end_of_test();

    foreach (ports[k]) begin
      longint sent[2];
      longint refused[2];
      longint offered;
      sent[0] = open_sent(OPEN_BEFORE, ports[k]);
      sent[1] = open_sent(OPEN_AFTER, ports[k]);
      refused[0] = sent[0] - open_delivered(OPEN_BEFORE, ports[k]);
      refused[1] = sent[1] - open_delivered(OPEN_AFTER, ports[k]);
      tb_log::info($sformatf("port block port %0d (%s): %0d of %0d packets refused in the window before the block, %0d of %0d in the window after",
                             ports[k], open_role(k, held), refused[0], sent[0], refused[1], sent[1]));
      if (refused[0] != 0)
        miss($sformatf("device %0d refused %0d of the %0d packets sent to port %0d before the block, so the load does not fit",
                       dev_id[0], refused[0], sent[0], ports[k]));
      offered = sent[0] * longint'(len + LINE_OVERHEAD);
      if (k >= held && bytes_before[ports[k]] * 100 < longint'(OPEN_CARRY_PERCENT) * offered)
        miss($sformatf("port %0d of device %0d carried %0d of the %0d bytes sent to it before the block, so the build does not carry the load",
                       ports[k], dev_id[0], bytes_before[ports[k]], offered));
      if (k >= held && refused[1] != 0)
        miss($sformatf("device %0d refused %0d of the %0d packets sent to open port %0d in the window after %s blocked, ING_DROP_ADMISSION up by %0d in the window, FREE_PAGES %0d of %0d",
                       dev_id[0], refused[1], sent[1], ports[k], held_text, admission[3] - admission[2],
                       free_pages[1], reset_free_pages[0]));
    end

    // Admission is the only drop cause open here
    begin
      longint missing;
      longint counted;
      missing = sb.missed_pair[0][0] + sb.missed_pair[0][1];
      counted = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
      if (missing != counted)
        miss($sformatf("%0d packets from device %0d were not delivered against %0d refused at its ingress", missing,
                       dev_id[0], counted));
    end
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Reserved-flow latency
  // ---------------------------------------------------------------------------

  // A reserved flow from device 1 to one port of device 2. Its zero-load
  // latency is the mean over packets sent one at a time. Then best-effort
  // traffic from both devices overloads the port while the flow runs at its
  // rate, and every packet of the flow must arrive within 1,200 cycles of
  // that latency.
  task test_perf_reserved();
    int port;
    int rsv_gbps;
    int source_gbps;
    int len;
    int voq;
    int status;
    int key;
    int dests[$];
    longint zero_sum;
    longint zero_min;
    longint zero_max;
    longint zero;
    longint worst;
    longint oldest;
    real offered;
    int expected;
    rate_tally_t port_from;
    rate_tally_t port_to;
    rsv_gbps = arg_int("rsv", 200);
    source_gbps = arg_int("rate", 400);
    len = arg_int("len", 512);
    perf_bring_up(4);
    port = ports[0];
    share_egress_buffer(1, arg_int("shares", 1));

    // Half of device 1's rate goes to the reserved flow
    voq = (voq_port_of[0][sysport(1, port)] << 3) | RSV_CLASS;
    setup_request(0, 0, voq, (port << 8) | dev_id[1], rsv_gbps * 160 / 3, 64, status);
    if (((status >> 8) & 1) == 0) begin
      tb_log::error($sformatf("reserved flow of %0d Gb/s to an idle port was not granted (SETUP_STATUS %08h)", rsv_gbps,
                              status));
      return;
    end
    key = scoreboard::flow_key((dev_id[0] << 5) | RSV_SRC_PORT, dev_id[1], port, RSV_CLASS);
    sb.latency_flow = key;

    // Zero load
    for (int k = 0; k < 16; k++) begin
      ing[0].push(sysport(1, port), RSV_CLASS, RSV_SRC_PORT, len);
      wait_drivers_idle();
      wait_delivered(6000);
    end
    zero_sum = 0;
    zero_min = 64'h7FFF_FFFF;
    zero_max = 0;
    foreach (sb.latency[i]) begin
      zero_sum += sb.latency[i];
      if (sb.latency[i] < zero_min) zero_min = sb.latency[i];
      if (sb.latency[i] > zero_max) zero_max = sb.latency[i];
    end
    zero = sb.latency.size() == 0 ? 0 : zero_sum / sb.latency.size();
    tb_log::info($sformatf("RATE reserved flow zero-load latency of %0d-byte packets: mean %0d, min %0d, max %0d cycles over %0d packets",
                           len, zero, zero_min, zero_max, sb.latency.size()));

    // Reserved and best-effort packets alternate at device 1, and device 2
    // loads the port through its loopback
    dests.push_back(sysport(1, port));
    dests.push_back(sysport(1, port));
    paced(0, 2 * rsv_gbps, dests, 0, len);
    ing[0].cfg.dest_tc = '{RSV_CLASS, 0};
    ing[0].cfg.src_port_min = RSV_SRC_PORT;
    ing[0].cfg.src_port_max = RSV_SRC_PORT;
    dests.delete();
    dests.push_back(sysport(1, port));
    paced(1, source_gbps, dests, 1, 0);
    wait_cycles(warmup);
    sb.latency.delete();
    sb.latency_at.delete();
    port_from = egress_tally(1, port);
    wait_cycles(window);
    port_to = egress_tally(1, port);
    worst = 0;
    foreach (sb.latency[i]) if (sb.latency[i] > worst) worst = sb.latency[i];
    oldest = 0;
    if (sb.flows.exists(key) && sb.flows[key].size() != 0) oldest = cycle - sb.flows[key][0].cycle;
    offered = real'(2 * rsv_gbps + source_gbps) / real'(TARGET_GBPS);
    expected = int'(real'(window) * real'(rsv_gbps) / 4.8 / real'(len + LINE_OVERHEAD));
    tb_log::info($sformatf("RATE reserved flow of %0d Gb/s under %0.2f:1 load of the port: %0d packets in %0d cycles (%0d offered), latency up to %0d cycles, oldest waiting %0d, against %0d + %0d",
                           rsv_gbps, offered, sb.latency.size(), window, expected, worst, oldest, zero, RSV_SLACK));
    if (worst > zero + RSV_SLACK || oldest > zero + RSV_SLACK)
      miss($sformatf("reserved flow of %0d Gb/s under %0.2f:1 load: latency up to %0d cycles, oldest waiting %0d, zero-load %0d",
                     rsv_gbps, offered, worst, oldest, zero));
    if (sb.latency.size() == 0) miss("no packet of the reserved flow arrived under load");

    // The port must be busy, or the best-effort traffic did not overload it
    tb_log::info($sformatf("RATE reserved flow: port %0d of device 2 carried %0.1f Gb/s under load", port,
                           tally_rate(port_from, port_to)));
    if (!meets_target(port_from, port_to))
      miss($sformatf("port %0d carried %0.1f Gb/s, so the best-effort traffic did not load it to %0d Gb/s", port,
                     tally_rate(port_from, port_to), TARGET_GBPS));
    stop_traffic();
    setup_request(0, 0, 0, dev_id[1], 0, 0, status, 1);
    drain();
    end_of_test();
    finish_misses();
  endtask
  // ---------------------------------------------------------------------------
  // Fairness
  // ---------------------------------------------------------------------------

  // Classes 0 to 3 weighted 1:2:4:8 by their quanta, each sent by both
  // devices to one port of device 2, which is eight sources. Each source's
  // rate in every window must be within 3 % of its weighted max-min share
  // of the port, with the demands the sources offer.
  task test_perf_fairness();
    int port;
    int windows;
    int rates[TB_DEVS];
    int index[TB_DEVS][4];
    int dests[$];
    rate_tally_t from[TB_DEVS][4];
    windows = arg_int("windows", 2);
    rates[0] = arg_int("rate", 400);
    rates[1] = TARGET_GBPS;
    perf_bring_up(4);
    port = ports[0];
    share_egress_buffer(1, arg_int("shares", 1));
    for (int c = 0; c < 4; c++) reg_write(1, R_QUANTUM + 4 * c, TB_CREDIT << c);
    for (int c = 0; c < 4; c++) dests.push_back(sysport(1, port));
    for (int d = 0; d < TB_DEVS; d++) begin
      paced(d, rates[d], dests, 0, arg_int("len", 1500));
      ing[d].cfg.dest_tc = '{0, 1, 2, 3};
      ing[d].cfg.src_port_min = d + 1;
      ing[d].cfg.src_port_max = d + 1;
    end

    // Shares of the port's line rate, from the rate each source offers
    pkm_dpi_share_clear();
    for (int d = 0; d < TB_DEVS; d++)
      for (int c = 0; c < 4; c++) index[d][c] = pkm_dpi_share_add(real'(1 << c), real'(rates[d]) / 4.0);
    pkm_dpi_share_solve(real'(TARGET_GBPS));

    wait_cycles(warmup);
    for (int w = 0; w < windows; w++) begin
      for (int d = 0; d < TB_DEVS; d++)
        for (int c = 0; c < 4; c++) from[d][c] = flow_tally(1, sysport(d, d + 1), c);
      wait_cycles(window);
      for (int d = 0; d < TB_DEVS; d++)
        for (int c = 0; c < 4; c++) begin
          real got;
          real share;
          got = tally_rate(from[d][c], flow_tally(1, sysport(d, d + 1), c));
          share = pkm_dpi_share(index[d][c]);
          tb_log::info($sformatf("RATE fairness window %0d device %0d class %0d (weight %0d): %0.2f Gb/s, share %0.2f Gb/s, off by %0.2f %%",
                                 w, dev_id[d], c, 1 << c, got, share, (got - share) * 100.0 / share));
          if (got > share * 1.03 || got < share * 0.97)
            miss($sformatf("window %0d: device %0d class %0d took %0.2f Gb/s against a share of %0.2f Gb/s", w,
                           dev_id[d], c, got, share));
        end
    end
    stop_traffic();
    drain();
    end_of_test();
    finish_misses();
  endtask
endclass
