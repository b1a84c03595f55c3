// =============================================================================
// tb_pk_ing_sched.sv : parking by device and by pool
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_ing_sched #(
  parameter int FULL = 0
);
  import pk_pkg::*;

  localparam build_t BUILD = make_build(TOPO_FABRIC, (FULL != 0) ? PROFILE_FULL : PROFILE_REDUCED);
  localparam int DEVICES = int'(BUILD.devices);
  localparam int PORTS = int'(BUILD.voq_ports);
  localparam int VOQS = PORTS * CLASSES;
  localparam int HISTORY = 8192;
  localparam int WATCHDOG = 400000;

  // The inputs reach the pick decision through two registers, and a request
  // is valid in the cycle after its decision
  localparam int INPUT_LAG = 3;

  // Stand-in for pk_voq and pk_buf: the pool is checked a few cycles after
  // the request, and a refused burst is reported later than that
  localparam int DECIDE_DELAY = 10;
  localparam int REFUSE_DELAY = 25;
  localparam int BURST_MIN = 6;
  localparam int BURST_MAX = 30;

  // Room of a pool, as pk_buf keeps it: open at room for a largest packet.
  // A burst pops packets of 7 cells, 3 at most, and the first device refused
  // holds the pool's turn until it pops. A burst on a link pool starts only
  // while the pool is open and reserves at most LINK_BURST_CELLS, its first
  // packet exempt. Other pools start on room for one packet.
  localparam int ROOM_CAP = 56;
  localparam int ROOM_OPEN = PKT_CELLS_MAX;
  localparam int PACKET_CELLS = 7;
  localparam int BURST_PACKETS = 3;
  localparam int LINK_BURST_CELLS = 22;
  localparam int DRAIN_CYCLES = 8;

  localparam int ENDLESS = 1000000000;

  // ---------------------------------------------------------------------------
  // Clock, reset and test control
  // ---------------------------------------------------------------------------

  logic   clk;
  logic   rst_n;
  longint cyc = 0;
  string  test_name;
  int     errors = 0;
  int     seed = 1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string reason);
    if (errors < 10) begin
      $display("ERROR %s: %s (cycle %0d)", test_name, reason, cyc);
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                         elig_valid;
  elig_evt_t                                    elig;
  logic                                         req_valid;
  logic                                         req_ready;
  burst_req_t                                   req;
  logic             [  DEVICES-1:0]             dev_ready;
  logic             [  DEVICES-1:0]             peer_synced;
  logic             [  DEVICES-1:0][POOL_W-1:0] dev_pool;
  logic             [MAX_POOLS-1:0]             pool_open;
  logic             [MAX_POOLS-1:0]             owner_valid;
  logic             [MAX_POOLS-1:0][ DEV_W-1:0] owner_dev;
  ing_sched_stats_t                             stats;

  pk_ing_sched #(
    .BUILD(BUILD)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_elig_valid      (elig_valid),
    .i_elig            (elig),
    .o_burst_req_valid (req_valid),
    .i_burst_req_ready (req_ready),
    .o_burst_req       (req),
    .i_dev_ready       (dev_ready),
    .i_peer_synced     (peer_synced),
    .i_dev_pool        (dev_pool),
    .i_pool_open       (pool_open),
    .i_pool_owner_valid(owner_valid),
    .i_pool_owner      (owner_dev),
    .o_stats           (stats)
  );

  // ---------------------------------------------------------------------------
  // Stand-in for pk_voq and pk_buf
  // ---------------------------------------------------------------------------

  typedef struct {
    int     port;
    int     tc;
    longint decide_at;
    longint report_at;
    bit     decided;
  } burst_s;

  int        port_dev     [    PORTS];
  bit        port_busy    [    PORTS];
  int        port_classes [    PORTS];
  int        packets      [     VOQS];
  bit        reserved     [     VOQS];
  burst_s    bursts       [        $];
  elig_evt_t events       [        $];

  // Pools: forced open or closed, or following a room that bursts take and
  // the link returns one cell at a time
  bit        room_mode    [MAX_POOLS];
  bit        forced_open  [MAX_POOLS];
  int        room         [MAX_POOLS];
  int        owner        [MAX_POOLS];
  bit        forced_held  [MAX_POOLS];
  int        forced_owner [MAX_POOLS];

  // Counts and the request log
  int        requested    [  DEVICES];
  int        accepted     [  DEVICES];
  int        port_packets [    PORTS];
  int        refused      [  DEVICES];
  int        parks;
  int        request_log  [        $];
  longint    event_at     [    PORTS];
  longint    request_at   [    PORTS];
  longint    handshakes   [        $];
  bit        strict_lag;
  bit        clearing;

  // Device state as the unit sees it in each cycle
  bit        issuable_hist[  DEVICES] [HISTORY];
  longint    wait_start   [    PORTS];
  int        live_bound;

  function automatic bit issuable(int dev);
    int pool = int'(dev_pool[dev]);
    return dev_ready[dev] && peer_synced[dev] && (pool < MAX_POOLS) && pool_open[pool] &&
           !(owner_valid[pool] && (int'(owner_dev[pool]) != dev));
  endfunction

  function automatic int voq_of(int port, int tc);
    return port * CLASSES + tc;
  endfunction

  function automatic elig_evt_t make_event(int port, int tc, bit done);
    elig_evt_t evt;
    evt            = '0;
    evt.voq        = VOQ_W'(voq_of(port, tc));
    evt.dst_dev    = DEV_W'(port_dev[port]);
    evt.eligible   = packets[voq_of(port, tc)] > 0;
    evt.reserved   = reserved[voq_of(port, tc)];
    evt.burst_done = done;
    return evt;
  endfunction

  // New packets on a VOQ, reported when it was empty
  task automatic add_packets(int port, int tc, int count);
    int voq = voq_of(port, tc);
    if (packets[voq] == 0) begin
      port_classes[port]++;
      packets[voq] = count;
      events.push_back(make_event(port, tc, 1'b0));
    end else if (packets[voq] < ENDLESS) begin
      packets[voq] += count;
    end
  endtask

  task automatic take_packet(int port, int tc);
    int voq = voq_of(port, tc);
    if (packets[voq] < ENDLESS) begin
      packets[voq]--;
      if (packets[voq] == 0) port_classes[port]--;
    end
  endtask

  // The request must follow a cycle in which the device could start
  task automatic check_lag(int dev);
    longint first;
    bit     found = 1'b0;
    if (strict_lag) begin
      first = cyc - INPUT_LAG;
    end else begin
      first = (handshakes.size() >= 4) ? handshakes[handshakes.size()-4] : 0;
      if (first < cyc - HISTORY + 1) first = cyc - HISTORY + 1;
    end
    for (longint at = cyc - INPUT_LAG; at >= first && at >= 0; at--) begin
      if (issuable_hist[dev][at%HISTORY]) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf("request for device %0d, not able to start before", dev));
    end
  endtask

  task automatic take_request(int voq);
    int port = voq / CLASSES;
    int tc = voq % CLASSES;
    int dev = port_dev[port];
    if (port_busy[port]) fail($sformatf("second burst on port %0d", port));
    if (packets[voq] == 0) fail($sformatf("request for VOQ %0d with no packets", voq));
    check_lag(dev);
    requested[dev]++;
    request_at[port] = cyc;
    request_log.push_back(port);
    handshakes.push_back(cyc);
    if (handshakes.size() > 8) void'(handshakes.pop_front());
    port_busy[port] = 1'b1;
    bursts.push_back('{port: port, tc: tc, decide_at: cyc + DECIDE_DELAY, report_at: 0,
                     decided: 1'b0});
  endtask

  function automatic bit link_pool(int pool);
    return (pool > int'(BUILD.groups)) && (pool < int'(cell_pools(BUILD)));
  endfunction

  // A burst pops if its device can start and its pool is open, one packet,
  // or for a pool that follows its room, as many as the room and the turn
  // let it. It then reports. A refused burst reports with its VOQ still
  // eligible.
  function automatic int pops_from_room(int pool, int dev, int port, int tc);
    int count = 0;
    int budget = LINK_BURST_CELLS;
    bit link = link_pool(pool);
    if ((owner[pool] >= 0) && (owner[pool] != dev)) return 0;
    if (!link || (room[pool] >= ROOM_OPEN)) begin
      while ((count < BURST_PACKETS) && (room[pool] >= PACKET_CELLS) && (packets[voq_of(
        port, tc
      )] - count > 0) && (!link || (count == 0) || (budget >= PACKET_CELLS))) begin
        room[pool] -= PACKET_CELLS;
        budget     -= PACKET_CELLS;
        count++;
      end
    end
    if (count > 0) owner[pool] = -1;
    else if (owner[pool] < 0) owner[pool] = dev;
    return count;
  endfunction

  task automatic step_bursts();
    for (int index = 0; index < bursts.size(); index++) begin
      int port = bursts[index].port;
      int tc = bursts[index].tc;
      int dev = port_dev[port];
      int pool = int'(dev_pool[dev]);
      if (!bursts[index].decided && (bursts[index].decide_at == cyc)) begin
        int pops = 0;
        if (dev_ready[dev] && peer_synced[dev] && (pool < MAX_POOLS)) begin
          if (room_mode[pool]) pops = pops_from_room(pool, dev, port, tc);
          else pops = issuable(dev) ? 1 : 0;
        end
        bursts[index].decided = 1'b1;
        if (pops > 0) begin
          accepted[dev] += pops;
          port_packets[port] += pops;
          repeat (pops) take_packet(port, tc);
          bursts[index].report_at = cyc + $urandom_range(BURST_MAX, BURST_MIN);
        end else begin
          refused[dev]++;
          bursts[index].report_at = cyc - DECIDE_DELAY + REFUSE_DELAY;
        end
      end
    end
    for (int index = bursts.size() - 1; index >= 0; index--) begin
      if (bursts[index].decided && (bursts[index].report_at <= cyc)) begin
        events.push_back(make_event(bursts[index].port, bursts[index].tc, 1'b1));
        bursts.delete(index);
      end
    end
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      elig_valid <= 1'b0;
    end else begin
      // Event taken at this edge
      if (elig_valid && elig.burst_done) begin
        port_busy[int'(elig.voq)/CLASSES] = 1'b0;
      end
      if (elig_valid && elig.eligible) begin
        event_at[int'(elig.voq)/CLASSES] = cyc;
      end

      for (int dev = 0; dev < DEVICES; dev++) begin
        issuable_hist[dev][cyc%HISTORY] = issuable(dev);
      end

      if (req_valid && req_ready) take_request(int'(req.voq));
      if (stats.dest_parked) parks++;
      step_bursts();

      // Waiting destinations that could start
      for (int port = 0; port < PORTS; port++) begin
        if ((port_classes[port] > 0) && !port_busy[port] && issuable(port_dev[port])) begin
          if (wait_start[port] < 0) begin
            wait_start[port] = cyc;
          end else if (cyc - wait_start[port] > live_bound) begin
            fail($sformatf("port %0d ready for %0d cycles", port, cyc - wait_start[port]));
            wait_start[port] = cyc;
          end
        end else begin
          wait_start[port] = -1;
        end
      end

      if (!clearing && (events.size() > 0)) begin
        elig_valid <= 1'b1;
        elig       <= events.pop_front();
      end else begin
        elig_valid <= 1'b0;
      end

      for (int pool = 0; pool < MAX_POOLS; pool++) begin
        if (room_mode[pool] && (room[pool] < ROOM_CAP) && (cyc % DRAIN_CYCLES == 0)) begin
          room[pool]++;
        end
        pool_open[pool]   <= room_mode[pool] ? (room[pool] >= ROOM_OPEN) : forced_open[pool];
        owner_valid[pool] <= room_mode[pool] ? (owner[pool] >= 0) : forced_held[pool];
        owner_dev[pool]   <= DEV_W'(room_mode[pool] ? owner[pool] : forced_owner[pool]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_pool(int pool, bit open);
    @(negedge clk);
    room_mode[pool]   = 1'b0;
    forced_open[pool] = open;
  endtask

  task automatic set_ready(int dev, bit ready);
    @(negedge clk);
    dev_ready[dev] = ready;
  endtask

  task automatic place(int dev, int pool);
    @(negedge clk);
    dev_pool[dev] = POOL_W'(pool);
  endtask

  task automatic add_port(int port, int dev, int tc, int count);
    @(negedge clk);
    port_dev[port] = dev;
    add_packets(port, tc, count);
  endtask

  function automatic int requests_of(int dev_a, int dev_b = -1);
    return requested[dev_a] + ((dev_b >= 0) ? requested[dev_b] : 0);
  endfunction

  // The ports must come back in this order. A port may be requested again
  // before the last of them, from the lane FIFO, while its pool is open.
  task automatic expect_order(string what, int from, int ports[$]);
    int seen[$];
    for (int index = from; index < request_log.size(); index++) begin
      int found[$] = seen.find_first_index(port) with (port == request_log[index]);
      if (found.size() == 0) seen.push_back(request_log[index]);
    end
    if (seen.size() < ports.size()) begin
      fail($sformatf("%s: %0d of %0d ports requested", what, seen.size(), ports.size()));
      return;
    end
    for (int index = 0; index < ports.size(); index++) begin
      if (seen[index] != ports[index]) begin
        fail($sformatf(
             "%s: port %0d came back in place %0d, expected %0d",
             what,
             seen[index],
             index,
             ports[index]
             ));
      end
    end
  endtask

  task automatic expect_none(string what, int dev, int earlier);
    if (requested[dev] != earlier) begin
      fail($sformatf("%s: %0d requests for device %0d", what, requested[dev] - earlier, dev));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Shared pool: device 2 with one destination port and device 3 with four
  // ---------------------------------------------------------------------------

  task automatic test_shared();
    int ports[$] = '{24, 16, 25, 26, 27};
    int from;
    int earlier;
    int before_parks;
    int share_2;
    int share_3;
    real share;

    place(2, 5);
    place(3, 5);
    set_ready(2, 1'b1);
    set_ready(3, 1'b1);
    set_pool(5, 1'b0);
    foreach (ports[index]) add_port(ports[index], (ports[index] < 24) ? 2 : 3, 0, ENDLESS);
    wait_cycles(300);
    expect_none("pool closed", 2, 0);
    expect_none("pool closed", 3, 0);

    // Opening returns the lanes in the order they were parked
    from = request_log.size();
    set_pool(5, 1'b1);
    wait_cycles(150);
    expect_order("pool opened", from, ports);

    // Room taken by bursts and returned one cell at a time
    @(negedge clk);
    room[5]      = 0;
    owner[5]     = -1;
    room_mode[5] = 1'b1;
    wait_cycles(2000);
    accepted[2] = 0;
    accepted[3] = 0;
    foreach (ports[index]) port_packets[ports[index]] = 0;
    refused[2]   = 0;
    refused[3]   = 0;
    earlier      = requests_of(2, 3);
    before_parks = parks;
    wait_cycles(30000);
    share_2 = accepted[2];
    share_3 = accepted[3];
    share   = real'(share_3) / real'(share_2 + share_3);
    $display(
      "INFO shared: accepted %0d and %0d, refused %0d and %0d, requests %0d, parks %0d, share %.3f",
      share_2, share_3, refused[2], refused[3], requests_of(2, 3) - earlier, parks - before_parks,
      share);
    if ((share < 0.76) || (share > 0.84)) begin
      fail($sformatf("device 3 got %.3f of the pool's packets with 4 of its 5 ports", share));
    end

    // Every port gets its fifth, so no port waits behind another of its device
    foreach (ports[index]) begin
      real part = real'(port_packets[ports[index]]) / real'(share_2 + share_3);
      if ((part < 0.16) || (part > 0.24)) begin
        fail($sformatf("port %0d got %.3f of the pool's packets", ports[index], part));
      end
    end
    // A pool list hands out a lane at a time, so few bursts find no room
    if ((refused[2] + refused[3]) * 20 > requests_of(2, 3) - earlier) begin
      fail($sformatf(
           "%0d of %0d bursts refused", refused[2] + refused[3], requests_of(2, 3) - earlier));
    end

    // A lane parks once per burst, and a walk that meets a closed pool stops
    // instead of parking the rest of its lanes again
    earlier = requests_of(2, 3) - earlier;
    if ((parks - before_parks) * 10 > earlier * 11) begin
      fail($sformatf("%0d parks for %0d requests", parks - before_parks, earlier));
    end
    if (share_2 + share_3 < 30000 * 95 / (100 * PACKET_CELLS * DRAIN_CYCLES)) begin
      fail($sformatf("%0d packets in 30,000 cycles leave the room unused", share_2 + share_3));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Closed pool under refused bursts
  // ---------------------------------------------------------------------------

  task automatic test_closed();
    int before_2;
    int before_4;
    int before_parks;
    int open_rate;
    int closed_rate;
    int late;
    int late_parks;

    place(2, 5);
    place(4, 6);
    set_ready(2, 1'b1);
    set_ready(4, 1'b1);
    set_pool(5, 1'b1);
    set_pool(6, 1'b1);
    for (int port = 16; port < 20; port++) add_port(port, 2, 1, ENDLESS);
    for (int port = 32; port < 36; port++) add_port(port, 4, 1, ENDLESS);
    wait_cycles(1000);
    before_4 = requested[4];
    wait_cycles(2000);
    open_rate = requested[4] - before_4;

    // Only lanes decided before the close may still ask for the pool
    set_pool(5, 1'b0);
    before_2 = requested[2];
    before_4 = requested[4];
    wait_cycles(100);
    late = requested[2] - before_2;
    if (late > 2) fail($sformatf("%0d requests after the close, 2 at most", late));

    // Then nothing moves toward the closed pool, neither requests nor parks
    before_2     = requested[2];
    before_parks = parks;
    wait_cycles(20000);
    closed_rate = (requested[4] - before_4) / 10;
    late_parks  = parks - before_parks;
    expect_none("pool closed for 20,000 cycles", 2, before_2);
    if (late_parks != 0) fail($sformatf("%0d parks while the pool stayed closed", late_parks));
    $display("INFO closed: %0d requests after the close, device 4 at %0d and %0d per 2,000 cycles",
             late, open_rate, closed_rate);
    if (closed_rate * 10 < open_rate * 9) begin
      fail($sformatf(
           "device 4 fell from %0d to %0d requests per 2,000 cycles", open_rate, closed_rate));
    end

    // Every lane comes back
    before_2 = requested[2];
    set_pool(5, 1'b1);
    wait_cycles(150);
    if (requested[2] - before_2 < 4) begin
      fail($sformatf("%0d of 4 lanes back after the pool opened", requested[2] - before_2));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device not ready, then ready with its pool closed
  // ---------------------------------------------------------------------------

  task automatic test_device();
    int ports[$] = '{58, 56, 57};
    int from;

    place(7, 8);
    set_pool(8, 1'b1);
    set_ready(7, 1'b0);
    foreach (ports[index]) add_port(ports[index], 7, 2, 1);
    wait_cycles(500);
    expect_none("device not ready", 7, 0);
    from = request_log.size();
    set_ready(7, 1'b1);
    wait_cycles(150);
    expect_order("device ready", from, ports);
    wait_cycles(100);

    // Parked on the device, then on the pool once the device is ready
    set_ready(7, 1'b0);
    set_pool(8, 1'b0);
    foreach (ports[index]) add_port(ports[index], 7, 3, 1);
    wait_cycles(500);
    set_ready(7, 1'b1);
    wait_cycles(500);
    expect_none("device ready, pool closed", 7, 3);
    from = request_log.size();
    set_pool(8, 1'b1);
    wait_cycles(150);
    expect_order("pool opened", from, ports);
  endtask

  // ---------------------------------------------------------------------------
  // Pool opening while the device is not ready
  // ---------------------------------------------------------------------------

  task automatic test_open_unready();
    int ports[$] = '{73, 72};
    int from;

    place(9, 10);
    set_pool(10, 1'b0);
    set_ready(9, 1'b1);
    foreach (ports[index]) add_port(ports[index], 9, 4, 1);
    wait_cycles(300);
    set_ready(9, 1'b0);
    wait_cycles(50);
    set_pool(10, 1'b1);
    wait_cycles(500);
    expect_none("pool open, device not ready", 9, 0);
    from = request_log.size();
    set_ready(9, 1'b1);
    wait_cycles(150);
    expect_order("device ready", from, ports);
  endtask

  // ---------------------------------------------------------------------------
  // Device leaving a pool that stays closed
  // ---------------------------------------------------------------------------

  task automatic test_move();
    int ports[$] = '{90, 88, 89};
    int from;

    place(11, 12);
    set_pool(12, 1'b0);
    set_pool(13, 1'b1);
    set_ready(11, 1'b1);
    foreach (ports[index]) add_port(ports[index], 11, 5, 1);
    wait_cycles(300);
    expect_none("pool closed", 11, 0);
    from = request_log.size();
    place(11, 13);
    wait_cycles(150);
    expect_order("device moved to an open pool", from, ports);
  endtask

  // ---------------------------------------------------------------------------
  // Destination port moved away from a device that is not ready
  // ---------------------------------------------------------------------------

  // The flush empties the port's VOQs and reports them, as pk_voq does
  // before software rewrites the destination
  task automatic flush_port(int port);
    @(negedge clk);
    for (int tc = 0; tc < CLASSES; tc++) begin
      if (packets[voq_of(port, tc)] > 0) begin
        packets[voq_of(port, tc)] = 0;
        port_classes[port]--;
        events.push_back(make_event(port, tc, 1'b0));
      end
    end
  endtask

  task automatic move_port(int port, int dev, int tc);
    @(negedge clk);
    port_dev[port] = dev;
    event_at[port] = -1;
    add_packets(port, tc, 1);
  endtask

  task automatic test_remap();
    int     ports        [$] = '{44, 41, 46, 43};
    int     stay         [$] = '{44, 46, 43};
    int     back         [$] = '{50, 53, 51, 52, 49};
    int     pooled       [$] = '{60, 63, 61};
    int     moved = 41;
    int     slot = 2;
    longint bound;
    int     from;
    int     before_parks;
    longint delay;

    place(5, 6);
    place(6, 7);
    set_pool(6, 1'b1);
    set_pool(7, 1'b1);
    set_ready(5, 1'b0);
    set_ready(6, 1'b1);
    foreach (ports[index]) add_port(ports[index], 5, 1, 1);
    wait_cycles(300);
    expect_none("device not ready", 5, 0);

    // The moved lane leaves the list at its place in one walk, and the
    // others park again
    flush_port(moved);
    wait_cycles(50);
    before_parks = parks;
    move_port(moved, 6, 2);
    wait_cycles(300);
    bound = 10 + 2 * (slot - 1);
    delay = request_at[moved] - event_at[moved];
    $display("INFO remap: moved lane requested %0d cycles after its event, %0d parks again", delay,
             parks - before_parks);
    if ((event_at[moved] < 0) || (request_at[moved] < event_at[moved])) begin
      fail($sformatf("moved port %0d not requested on its new device", moved));
    end else if (delay > bound) begin
      fail($sformatf("moved port %0d requested after %0d cycles, %0d at most", moved, delay, bound
           ));
    end
    if (parks - before_parks != stay.size()) begin
      fail($sformatf("%0d parks in the walk, %0d expected", parks - before_parks, stay.size()));
    end
    expect_none("device still not ready", 5, 0);

    from = request_log.size();
    set_ready(5, 1'b1);
    wait_cycles(150);
    expect_order("device ready", from, stay);

    // The old device returns during the walk: every lane is served, the
    // lanes parked again before the return in a second walk
    set_ready(5, 1'b0);
    wait_cycles(50);
    foreach (back[index]) add_port(back[index], 5, 3, 1);
    wait_cycles(300);
    flush_port(53);
    wait_cycles(50);
    from = request_log.size();
    move_port(53, 6, 4);
    while (event_at[53] < 0) @(negedge clk);
    wait_cycles(8);
    set_ready(5, 1'b1);
    wait_cycles(150);
    if (request_log.size() - from != back.size()) begin
      fail($sformatf(
           "%0d of %0d lanes requested after the return", request_log.size() - from, back.size()));
    end
    delay = request_at[53] - event_at[53];
    if ((request_at[53] < event_at[53]) || (delay > bound)) begin
      fail($sformatf("moved port 53 requested after %0d cycles, %0d at most", delay, bound));
    end
    for (int index = from; index < request_log.size(); index++) begin
      $display("INFO remap: request %0d after the return for port %0d", index - from,
               request_log[index]);
    end

    // A lane parked on the pool list of a ready device leaves it the same way
    place(8, 9);
    set_pool(9, 1'b0);
    set_ready(8, 1'b1);
    foreach (pooled[index]) add_port(pooled[index], 8, 5, 1);
    wait_cycles(300);
    expect_none("pool closed", 8, 0);
    flush_port(63);
    wait_cycles(50);
    before_parks = parks;
    move_port(63, 6, 6);
    wait_cycles(300);
    delay = request_at[63] - event_at[63];
    if ((event_at[63] < 0) || (request_at[63] < event_at[63]) || (delay > bound)) begin
      fail($sformatf("moved port 63 requested after %0d cycles, %0d at most", delay, bound));
    end
    if (parks - before_parks != pooled.size() - 1) begin
      fail($sformatf(
           "%0d parks in the pool walk, %0d expected", parks - before_parks, pooled.size() - 1));
    end
    expect_none("pool still closed", 8, 0);
    from = request_log.size();
    set_pool(9, 1'b1);
    wait_cycles(150);
    expect_order("pool opened", from, '{60, 61});
  endtask

  // ---------------------------------------------------------------------------
  // Random readiness, placement, pool state and turns
  // ---------------------------------------------------------------------------

  task automatic add_random_packets(int ports[$]);
    int port = ports[$urandom_range(ports.size()-1, 0)];
    add_packets(port, $urandom_range(CLASSES - 1, 0), $urandom_range(4, 1));
  endtask

  task automatic test_random();
    int used_devices = 12;
    int used_pools = 5;
    int used_ports[$];

    strict_lag = 1'b0;
    live_bound = 4 * PORTS + 600;
    for (int dev = 1; dev <= used_devices; dev++) begin
      int count = $urandom_range(12, 1);
      for (int index = 0; index < count; index++) begin
        int port;
        do begin
          port = $urandom_range(PORTS - 1, 0);
        end while (port_dev[port] >= 0);
        port_dev[port] = dev;
        used_ports.push_back(port);
        for (int tc = 0; tc < CLASSES; tc++) reserved[voq_of(port, tc)] = ($urandom % 4) == 0;
      end
      place(dev, $urandom_range(used_pools - 1, 0));
      set_ready(dev, 1'b1);
    end
    for (int pool = 0; pool < used_pools; pool++) set_pool(pool, 1'b1);

    // Pools open and close faster in every other round
    for (int round = 0; round < 8; round++) begin
      // Changes everywhere
      for (int step = 0; step < 2000; step++) begin
        @(negedge clk);
        req_ready = ($urandom % 100) < 85;
        if (($urandom % 300) == 0) begin
          int dev = $urandom_range(used_devices, 1);
          dev_ready[dev] = !dev_ready[dev] && (int'(dev_pool[dev]) < MAX_POOLS);
        end
        if (($urandom % 500) == 0) begin
          int dev = $urandom_range(used_devices, 1);
          if (($urandom % 8) == 0) begin
            dev_pool[dev]  = POOL_W'(POOL_NONE);
            dev_ready[dev] = 1'b0;
          end else begin
            dev_pool[dev] = POOL_W'($urandom_range(used_pools - 1, 0));
          end
        end
        if (($urandom % ((round % 2 == 0) ? 30 : 6)) == 0) begin
          int pool = $urandom_range(used_pools - 1, 0);
          forced_open[pool] = !forced_open[pool];
        end
        if (($urandom % 200) == 0) begin
          int pool = $urandom_range(used_pools - 1, 0);
          forced_held[pool]  = !forced_held[pool];
          forced_owner[pool] = $urandom_range(used_devices, 1);
        end
        if (($urandom % 8) == 0) begin
          add_random_packets(used_ports);
        end
      end

      // Everything ready and open: every waiting destination is served
      @(negedge clk);
      for (int dev = 1; dev <= used_devices; dev++) begin
        if (int'(dev_pool[dev]) >= MAX_POOLS) begin
          dev_pool[dev] = POOL_W'($urandom_range(used_pools - 1, 0));
        end
        dev_ready[dev] = 1'b1;
      end
      for (int pool = 0; pool < used_pools; pool++) begin
        forced_open[pool] = 1'b1;
        forced_held[pool] = 1'b0;
      end
      for (int step = 0; step < 3000; step++) begin
        @(negedge clk);
        req_ready = ($urandom % 100) < 85;
        if (($urandom % 40) == 0) begin
          add_random_packets(used_ports);
        end
      end
    end

    // Drained
    @(negedge clk);
    req_ready = 1'b1;
    wait_cycles(live_bound + 200);
    foreach (used_ports[index]) begin
      if (port_classes[used_ports[index]] != 0) begin
        fail($sformatf("port %0d still has packets at the end", used_ports[index]));
      end
    end
    $display("INFO random: %0d requests, %0d accepted, %0d refused", request_log.size(),
             accepted.sum(), refused.sum());
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "shared";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_n       = 1'b0;
    req_ready   = 1'b1;
    dev_ready   = '0;
    peer_synced = '1;
    dev_pool    = '0;
    pool_open   = '0;
    owner_valid = '0;
    owner_dev   = '0;
    strict_lag  = 1'b1;
    live_bound  = 4 * PORTS + 600;
    clearing    = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      port_dev[port]   = -1;
      wait_start[port] = -1;
      event_at[port]   = -1;
      request_at[port] = -1;
    end
    for (int dev = 0; dev < DEVICES; dev++) begin
      for (int at = 0; at < HISTORY; at++) issuable_hist[dev][at] = 1'b0;
    end
    for (int pool = 0; pool < MAX_POOLS; pool++) owner[pool] = -1;

    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(PORTS + 4);
    @(negedge clk);
    clearing = 1'b0;

    case (test_name)
      "shared":       test_shared();
      "closed":       test_closed();
      "device":       test_device();
      "open_unready": test_open_unready();
      "move":         test_move();
      "remap":        test_remap();
      "random":       test_random();
      default:        fail($sformatf("no test %s", test_name));
    endcase
    wait_cycles(100);

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    wait (cyc == WATCHDOG);
    fail("watchdog");
    $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
