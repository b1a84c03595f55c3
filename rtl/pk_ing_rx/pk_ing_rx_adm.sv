// =============================================================================
// pk_ing_rx_adm.sv : ingress lookup and admission pipeline
// =============================================================================

module pk_ing_rx_adm
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW = 13,
  localparam int unsigned SLOTS   = BUILD.rsv_flows,
  localparam int unsigned VOQ_AW  = $clog2(BUILD.voqs),
  localparam int unsigned DEVICES = BUILD.devices,
  localparam int unsigned DEV_AW  = $clog2(BUILD.devices),
  localparam int unsigned PORT_AW = $clog2(BUILD.voq_ports)
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // The configuration and table words carry fields of other units and tables
  /* verilator lint_off UNUSEDSIGNAL */
  input regs_cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Table clear and table access
  input  logic                 i_init_valid,
  input  logic [  INIT_AW-1:0] i_init_addr,
  input  logic                 i_map_wr,
  input  logic                 i_map_rd,
  input  logic                 i_group_wr,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [         15:0] i_tbl_addr,
  input  logic [         31:0] i_tbl_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                 o_map_rd_valid,
  output logic [         31:0] o_map_rd_data,
  output logic [MC_REFS_W-1:0] o_max_group,

  // Accepted beats
  input logic                        i_beat_valid,
  input logic                        i_beat_sop,
  input logic                        i_beat_last,
  input ing_tuser_t                  i_beat_user,
  input logic       [BEAT_BYTES-1:0] i_beat_keep,

  // Pool state
  input logic        [CLASSES-1:0][ PAGE_W:0] i_thr,
  input logic signed [ DESC_W+1:0]            i_desc_base,
  input logic        [  SLOTS-1:0]            i_slot_valid,
  input logic        [  SLOTS-1:0][VOQ_W-1:0] i_slot_voq,
  input logic        [  SLOTS-1:0][ PAGE_W:0] i_slot_min,
  input logic        [  SLOTS-1:0]            i_slot_changed,
  input logic        [   PAGE_W:0]            i_free_shared,
  input logic        [   PAGE_W:0]            i_free_room,

  // Unicast pages held per destination device, and the devices draining
  input logic [DEVICES-1:0][PAGE_W:0] i_dev_pages,
  input logic [DEVICES-1:0]           i_draining,

  // Release side
  input logic                 i_copy_wr_en,
  input logic [   VOQ_AW-1:0] i_copy_wr_addr,
  input logic [     PAGE_W:0] i_copy_wr_data,
  input logic                 i_copy_next_en,
  input logic [   VOQ_AW-1:0] i_copy_next_addr,
  input logic [  CLASSES-1:0] i_mc_rel,
  input logic [     PAGE_W:0] i_rel_step,
  input logic [     PAGE_W:0] i_rel_step_up,
  input logic [     PAGE_W:0] i_rel_step_down,
  input logic [  MC_REFS_W:0] i_owed_dec,
  input logic                 i_port_copy_wr_en,
  input logic [  PORT_AW-1:0] i_port_copy_wr_addr,
  input logic [     PAGE_W:0] i_port_copy_wr_data,

  // Beat decisions, one per accepted beat in order
  output logic o_dec_valid,
  output logic o_dec_send,
  output logic o_dec_sop,
  output logic o_dec_eop,
  output logic o_dec_abort,
  output logic o_dec_page,

  // Packet records, at the end of every admitted packet
  output logic                     o_rec_valid,
  output enq_req_t                 o_rec,
  output logic     [MC_REFS_W-1:0] o_rec_need,
  output logic                     o_rec_aborted,

  // Device count updates
  output logic               o_dev_adm_valid,
  output logic [DEVICES-1:0] o_dev_adm_oh,
  output logic               o_dev_adm_abort,
  output logic               o_dev_start_valid,
  output logic [PORT_AW-1:0] o_dev_start_port,
  output logic [ DEV_AW-1:0] o_dev_start_dev,

  // Pool updates
  output logic                    o_page_inc,
  output logic                    o_slot_upd,
  output logic        [SLOTS-1:0] o_slot_oh,
  output logic signed [      7:0] o_slot_delta,

  // Packet outcomes
  output logic          o_refused,
  output ing_rx_stats_t o_drops
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned SYSPORTS = DEVICES * EGR_PORTS;
  localparam int unsigned GROUPS = BUILD.mc_groups;
  localparam int unsigned SYS_AW = $clog2(SYSPORTS);
  localparam int unsigned GROUP_AW = $clog2(GROUPS);
  localparam int unsigned GROUP_W = MC_REFS_W + MC_MEMBER_W;
  localparam int unsigned CNT_W = PAGE_W + 1;
  localparam int unsigned MAP_W = 1 + VOQ_PORT_W;
  localparam int unsigned MAX_PKT_BEATS = MAX_PKT_BYTES / BEAT_BYTES;
  localparam int unsigned IDX_W = $clog2(MAX_PKT_BEATS + 1);
  localparam int unsigned OWED_W = DESC_W + 2;

  // A group may name each VOQ port once
  localparam int unsigned MAX_GROUP = 2 ** VOQ_PORT_W;

  // Device room = ((room pages << DEV_SHIFT) - device pages) >> PORT_SHIFT
  // Port room = min(room pages, device room) - port pages
  localparam int unsigned DEV_SHIFT = 1;
  localparam int unsigned PORT_SHIFT = 1;

  // A device that is not draining is refused where it holds half the free
  // shared pages and the packet's port holds 1/2^PORT_ESC of them
  localparam int unsigned PORT_ESC = 5;
  localparam int unsigned ESC_W = CNT_W + PORT_ESC + 1;

  // Rooms are signed and reach (room pages << DEV_SHIFT)
  localparam int unsigned ROOM_W = CNT_W + DEV_SHIFT + PORT_SHIFT + 2;
  localparam logic signed [ROOM_W-1:0] ROOM_MAX = {1'b0, {(ROOM_W - 1) {1'b1}}};

  localparam logic signed [7:0] PAGE_UP = 8'sd1;
  localparam logic signed [7:0] PAGES_DOWN = -8'sd36;

  // Sideband kept after the mapping lookup
  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic              mc;
    logic [TC_W-1:0]   tc;
  } user_t;

  // Picks a candidate with gates rather than a multiplexer. Synthesis merges
  // adders that share an input and feed one multiplexer, which would put the
  // admission decision back in front of the adder.
  function automatic logic [CNT_W-1:0] gate_cnt(logic pick, logic [CNT_W-1:0] value);
    return value & {CNT_W{pick}};
  endfunction

  function automatic logic [OWED_W-1:0] gate_owed(logic pick, logic [OWED_W-1:0] value);
    return value & {OWED_W{pick}};
  endfunction

  function automatic logic [3:0] ones8(logic [7:0] bits);
    logic [3:0] sum;
    sum = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      sum = sum + 4'(bits[b]);
    end
    return sum;
  endfunction

  // A room of zero or less admits nothing
  function automatic logic below_room(logic [CNT_W-1:0] held, logic signed [ROOM_W-1:0] thr);
    return $signed({{(ROOM_W - CNT_W) {1'b0}}, held}) < thr;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic                 map_wr_en;
  logic [   SYS_AW-1:0] map_wr_addr;
  logic [    MAP_W-1:0] map_wr_data;
  logic                 map_rd_en;
  logic [   SYS_AW-1:0] map_rd_addr;
  logic [    MAP_W-1:0] map_rd_data;

  logic                   group_wr_en;
  logic [   GROUP_AW-1:0] group_wr_addr;
  logic [    GROUP_W-1:0] group_wr_data;
  logic [    GROUP_W-1:0] group_rd_data;
  logic [  MC_REFS_W-1:0] group_count_in;
  logic [  MC_REFS_W-1:0] group_rd_count;
  logic [MC_MEMBER_W-1:0] group_rd_base;
  logic [   GROUP_AW-1:0] c0_group_addr;

  logic                 adm_wr_en;
  logic [   VOQ_AW-1:0] adm_wr_addr;
  logic [    CNT_W-1:0] adm_wr_data;
  logic                 adm_rd_en;
  logic [   VOQ_AW-1:0] adm_rd_addr;
  logic [    CNT_W-1:0] adm_rd_data;

  logic                 copy_wr_en;
  logic [   VOQ_AW-1:0] copy_wr_addr;
  logic [    CNT_W-1:0] copy_wr_data;
  logic [    CNT_W-1:0] copy_rd_data;

  logic                 port_adm_wr_en;
  logic [  PORT_AW-1:0] port_adm_wr_addr;
  logic [    CNT_W-1:0] port_adm_wr_data;
  logic [  PORT_AW-1:0] port_rd_addr;
  logic [    CNT_W-1:0] port_adm_rd_data;
  logic                 port_copy_wr_en;
  logic [  PORT_AW-1:0] port_copy_wr_addr;
  logic [    CNT_W-1:0] port_copy_wr_data;
  logic [    CNT_W-1:0] port_copy_rd_data;

  assign group_count_in = (i_tbl_wdata[26:16] > MC_REFS_W'(MAX_GROUP)) ? MC_REFS_W'(MAX_GROUP) : i_tbl_wdata[26:16];

  // The clear walk owns the write ports until it ends
  always_comb begin
    map_wr_en     = i_map_wr;
    map_wr_addr   = i_tbl_addr[SYS_AW-1:0];
    map_wr_data   = {i_tbl_wdata[15], i_tbl_wdata[VOQ_PORT_W-1:0]};
    group_wr_en   = i_group_wr;
    group_wr_addr = i_tbl_addr[GROUP_AW-1:0];
    group_wr_data = {group_count_in, i_tbl_wdata[MC_MEMBER_W-1:0]};
    copy_wr_en    = i_copy_wr_en;
    copy_wr_addr  = i_copy_wr_addr;
    copy_wr_data  = i_copy_wr_data;
    port_copy_wr_en   = i_port_copy_wr_en;
    port_copy_wr_addr = i_port_copy_wr_addr;
    port_copy_wr_data = i_port_copy_wr_data;
    if (i_init_valid) begin
      map_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(SYSPORTS));
      map_wr_addr   = i_init_addr[SYS_AW-1:0];
      map_wr_data   = '0;
      group_wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(GROUPS));
      group_wr_addr = i_init_addr[GROUP_AW-1:0];
      group_wr_data = '0;
      copy_wr_en    = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS));
      copy_wr_addr  = i_init_addr[VOQ_AW-1:0];
      copy_wr_data  = '0;
      port_copy_wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS));
      port_copy_wr_addr = i_init_addr[PORT_AW-1:0];
      port_copy_wr_data = '0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH(MAP_W),
    .DEPTH(SYSPORTS)
  ) u_map (
    .i_clk    (i_clk),
    .i_wr_en  (map_wr_en),
    .i_wr_addr(map_wr_addr),
    .i_wr_data(map_wr_data),
    .i_rd_en  (map_rd_en),
    .i_rd_addr(map_rd_addr),
    .o_rd_data(map_rd_data)
  );

  // The group entries sit on macros in every build, where flops would cost
  // more than the macro. Count and base are read together at the first
  // beat, so that a packet taken around a group write uses one list.
  pk_ram_1r1w #(
    .WIDTH       (GROUP_W),
    .DEPTH       (GROUPS),
    .FORCE_MACROS(1'b1)
  ) u_group (
    .i_clk    (i_clk),
    .i_wr_en  (group_wr_en),
    .i_wr_addr(group_wr_addr),
    .i_wr_data(group_wr_data),
    .i_rd_en  (map_rd_en),
    .i_rd_addr(c0_group_addr),
    .o_rd_data(group_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(CNT_W),
    .DEPTH(VOQS)
  ) u_admitted (
    .i_clk    (i_clk),
    .i_wr_en  (adm_wr_en),
    .i_wr_addr(adm_wr_addr),
    .i_wr_data(adm_wr_data),
    .i_rd_en  (adm_rd_en),
    .i_rd_addr(adm_rd_addr),
    .o_rd_data(adm_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(CNT_W),
    .DEPTH(VOQS)
  ) u_released_copy (
    .i_clk    (i_clk),
    .i_wr_en  (copy_wr_en),
    .i_wr_addr(copy_wr_addr),
    .i_wr_data(copy_wr_data),
    .i_rd_en  (adm_rd_en),
    .i_rd_addr(adm_rd_addr),
    .o_rd_data(copy_rd_data)
  );

  // The port totals answer in the cycle after the read, so that C3 can
  // form the pages held by the port. They sit on macros in every build,
  // where flops would cost more than the macro.
  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (VOQ_PORTS),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_port_admitted (
    .i_clk    (i_clk),
    .i_wr_en  (port_adm_wr_en),
    .i_wr_addr(port_adm_wr_addr),
    .i_wr_data(port_adm_wr_data),
    .i_rd_en  (adm_rd_en),
    .i_rd_addr(port_rd_addr),
    .o_rd_data(port_adm_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (VOQ_PORTS),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_port_released_copy (
    .i_clk    (i_clk),
    .i_wr_en  (port_copy_wr_en),
    .i_wr_addr(port_copy_wr_addr),
    .i_wr_data(port_copy_wr_data),
    .i_rd_en  (adm_rd_en),
    .i_rd_addr(port_rd_addr),
    .o_rd_data(port_copy_rd_data)
  );

  // Largest group written since reset, for the descriptor headroom
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_max_group <= '0;
    end else if (i_group_wr && (group_count_in > o_max_group)) begin
      o_max_group <= group_count_in;
    end
  end

  // ---------------------------------------------------------------------------
  // C0: accepted beat, table reads
  // ---------------------------------------------------------------------------

  logic                        c0_valid;
  logic                        c0_sop;
  logic                        c0_last;
  ing_tuser_t                  c0_user;
  logic       [BEAT_BYTES-1:0] c0_keep;
  logic       [     IDX_W-1:0] c0_idx;
  logic       [     IDX_W-1:0] next_idx_r;
  logic                        c0_dev_ok;
  logic       [    DEV_AW-1:0] c0_dev;
  logic                        c0_group_ok;
  logic       [    SYS_AW-1:0] c0_sys_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_valid   <= 1'b0;
      next_idx_r <= '0;
    end else begin
      c0_valid <= i_beat_valid;
      if (i_beat_valid) begin
        if (i_beat_sop) begin
          next_idx_r <= IDX_W'(1);
        end else if (next_idx_r != '1) begin
          next_idx_r <= next_idx_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      c0_sop  <= i_beat_sop;
      c0_last <= i_beat_last;
      c0_user <= i_beat_user;
      c0_keep <= i_beat_keep;
      c0_idx  <= i_beat_sop ? '0 : next_idx_r;
    end
  end

  assign c0_dev_ok = ({1'b0, c0_user.dst_sysport[SYSPORT_W-1:PORT_W]} < (DEV_W + 1)'(DEVICES));
  assign c0_group_ok = ({1'b0, c0_user.mc_group} < (MC_GROUP_W + 1)'(GROUPS));
  assign c0_sys_addr = {
    c0_user.dst_sysport[PORT_W+DEV_AW-1:PORT_W], c0_user.dst_sysport[PORT_W-1:0]
  };
  assign c0_group_addr = c0_user.mc_group[GROUP_AW-1:0];
  assign c0_dev = c0_user.dst_sysport[PORT_W+DEV_AW-1:PORT_W];

  // A table read uses the port in a cycle with no beat in C0
  assign map_rd_en = (c0_valid && c0_sop) || i_map_rd;
  assign map_rd_addr = c0_valid ? c0_sys_addr : i_tbl_addr[SYS_AW-1:0];

  // ---------------------------------------------------------------------------
  // C1 and C2: keep count, mapping
  // ---------------------------------------------------------------------------

  logic                       c1_valid;
  logic                       c1_sop;
  logic                       c1_last;
  user_t                      c1_user;
  logic  [    IDX_W-1:0]      c1_idx;
  logic                       c1_dev_ok;
  logic  [   DEV_AW-1:0]      c1_dev;
  logic                       c1_group_ok;
  logic  [         15:0][3:0] c1_nibble;
  logic                       c1_tbl_rd;
  logic  [          7:0]      c1_bytes_sum;

  logic                       c2_valid;
  logic                       c2_sop;
  logic                       c2_last;
  user_t                      c2_user;
  logic  [    IDX_W-1:0]      c2_idx;
  logic                       c2_dev_ok;
  logic  [   DEV_AW-1:0]      c2_dev;
  logic                       c2_group_ok;
  logic  [          7:0]      c2_bytes;
  logic                       c2_tbl_rd;
  logic                       c2_mapped;
  logic  [    VOQ_W-1:0]      c2_voq;
  logic  [MC_REFS_W-1:0]      c2_count;
  logic  [MC_MEMBER_W-1:0]    c2_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid  <= 1'b0;
      c2_valid  <= 1'b0;
      c1_tbl_rd <= 1'b0;
      c2_tbl_rd <= 1'b0;
    end else begin
      c1_valid  <= c0_valid;
      c2_valid  <= c1_valid;
      c1_tbl_rd <= i_map_rd;
      c2_tbl_rd <= c1_tbl_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_sop <= c0_sop;
    c1_last <= c0_last;
    c1_user <= '{
      src_port: c0_user.src_port,
      mc: c0_user.mc,
      tc: c0_user.tc
    };
    c1_idx <= c0_idx;
    c1_dev_ok <= c0_dev_ok;
    c1_dev <= c0_dev;
    c1_group_ok <= c0_group_ok;
    for (int unsigned n = 0; n < 16; n++) begin
      c1_nibble[n] <= ones8(c0_keep[8*n+:8]);
    end

    c2_sop      <= c1_sop;
    c2_last     <= c1_last;
    c2_user     <= c1_user;
    c2_idx      <= c1_idx;
    c2_dev_ok   <= c1_dev_ok;
    c2_dev      <= c1_dev;
    c2_group_ok <= c1_group_ok;
    c2_bytes    <= c1_bytes_sum;
  end

  always_comb begin
    c1_bytes_sum = '0;
    for (int unsigned n = 0; n < 16; n++) begin
      c1_bytes_sum = c1_bytes_sum + 8'(c1_nibble[n]);
    end
  end

  assign o_map_rd_valid = c2_tbl_rd;
  assign o_map_rd_data = {16'd0, map_rd_data[MAP_W-1], 5'd0, map_rd_data[VOQ_PORT_W-1:0]};

  assign c2_mapped = c2_dev_ok && map_rd_data[MAP_W-1]
                  && ({1'b0, map_rd_data[VOQ_PORT_W-1:0]} < (VOQ_PORT_W + 1)'(VOQ_PORTS));
  assign c2_voq = {map_rd_data[VOQ_PORT_W-1:0], c2_user.tc};
  assign {group_rd_count, group_rd_base} = group_rd_data;
  assign c2_count = c2_group_ok ? group_rd_count : '0;
  assign c2_base  = group_rd_base;

  assign adm_rd_en = c2_valid && c2_sop;
  assign adm_rd_addr = c2_voq[VOQ_AW-1:0];
  assign port_rd_addr = c2_voq[TC_W+:PORT_AW];

  // ---------------------------------------------------------------------------
  // C3: reserved slot and forwarding matches
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic [VOQ_AW-1:0] voq;
    logic [CNT_W-1:0]  count;
  } wr_hist_t;

  typedef struct packed {
    logic               valid;
    logic [PORT_AW-1:0] port;
    logic [CNT_W-1:0]   count;
  } port_hist_t;

  logic                     c3_valid;
  logic                     c3_sop;
  logic                     c3_last;
  user_t                    c3_user;
  logic     [    IDX_W-1:0] c3_idx;
  logic     [    LEN_W-1:0] c3_len;
  logic                     c3_mapped;
  logic     [   DEV_AW-1:0] c3_dev;
  logic     [    VOQ_W-1:0] c3_voq;
  logic     [MC_REFS_W-1:0] c3_count;
  logic   [MC_MEMBER_W-1:0] c3_base;
  logic     [    SLOTS-1:0] c3_slot;
  logic     [          2:0] c3_fwd;
  logic                     c3_rel_hit;
  logic     [    CNT_W-1:0] c3_rel_total;
  logic     [  PORT_AW-1:0] c3_port;
  logic                     c3_port_rel_hit;
  logic     [    CNT_W-1:0] c3_port_rel_total;
  logic     [    CNT_W-1:0] c3_port_admitted;
  logic     [    CNT_W-1:0] c3_port_released;

  // Write history of the admitted counts, newest first
  wr_hist_t                 w1_r;
  wr_hist_t                 w2_r;
  logic                     w3_valid_r;
  logic     [    CNT_W-1:0] w3_count_r;
  wr_hist_t                 c5_wr;
  logic     [   VOQ_AW-1:0] c5_wr_voq;

  // Write history of the port admitted totals, newest first
  port_hist_t               pw1_r;
  port_hist_t               pw2_r;
  port_hist_t               c5_port_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c3_sop    <= c2_sop;
    c3_last   <= c2_last;
    c3_user   <= c2_user;
    c3_idx    <= c2_idx;
    c3_len    <= {c2_idx, 7'd0} + LEN_W'(c2_bytes);
    c3_mapped <= c2_mapped;
    c3_dev    <= c2_dev;
    c3_voq    <= c2_voq;
    c3_count  <= c2_count;
    c3_base   <= c2_base;
  end

  // Released totals written while the copy is read, newest kept
  always_ff @(posedge i_clk) begin
    c3_rel_hit   <= i_copy_wr_en && (i_copy_wr_addr == c2_voq[VOQ_AW-1:0]);
    c3_rel_total <= i_copy_wr_data;
  end

  always_ff @(posedge i_clk) begin
    c3_port_rel_hit   <= i_port_copy_wr_en && (i_port_copy_wr_addr == port_rd_addr);
    c3_port_rel_total <= i_port_copy_wr_data;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      c3_slot[s] <= i_slot_valid[s] && (i_slot_voq[s] == c2_voq);
    end
  end

  // Matches against what W1..W3 will hold when the RAM data arrives
  assign c3_fwd = {
    w2_r.voq == c3_voq[VOQ_AW-1:0], w1_r.voq == c3_voq[VOQ_AW-1:0], c5_wr_voq == c3_voq[VOQ_AW-1:0]
  };

  // Pages held by the port, lacking the pages of C5 in this cycle and the
  // next. The port tables answer here, so the two writes the read missed
  // come from W1 and W2, and a release written while the copy was read is
  // taken from C2. Releases written later are missed, which only overstates
  // the pages held.
  assign c3_port = c3_voq[TC_W+:PORT_AW];

  always_comb begin
    c3_port_admitted = port_adm_rd_data;
    if (pw2_r.valid && (pw2_r.port == c3_port)) begin
      c3_port_admitted = pw2_r.count;
    end
    if (pw1_r.valid && (pw1_r.port == c3_port)) begin
      c3_port_admitted = pw1_r.count;
    end
    c3_port_released = c3_port_rel_hit ? c3_port_rel_total : port_copy_rd_data;
  end

  // ---------------------------------------------------------------------------
  // C4: count of the VOQ and the limits
  // ---------------------------------------------------------------------------

  logic                        c4_valid;
  logic                        c4_sop;
  logic                        c4_last;
  user_t                       c4_user;
  logic        [    IDX_W-1:0] c4_idx;
  logic        [    LEN_W-1:0] c4_len;
  logic                        c4_mapped;
  logic        [   DEV_AW-1:0] c4_dev;
  logic        [  PORT_AW-1:0] c4_port;
  logic        [      CNT_W:0] c4_dev_pages;
  logic        [    CNT_W-1:0] c4_port_held;
  logic        [    CNT_W-1:0] c4_port_read;
  logic                        c4_port_wr_hit;
  logic        [    CNT_W-1:0] c4_port_admitted;
  logic        [          1:0] c4_fwd_port;
  logic        [          2:0] fwd_sum;
  logic        [          4:0] c4_alpha;
  logic        [          4:0] c4_alpha_dev;
  logic signed [   ROOM_W-1:0] c4_pool_left;
  logic signed [   ROOM_W-1:0] c4_dev_left;
  logic                        c4_hold;
  logic        [    CNT_W-1:0] c4_port_pages;
  logic                        c4_dev_full;
  logic                        c4_port_full;
  logic                        c4_port_match_cur;
  logic        [    VOQ_W-1:0] c4_voq;
  logic        [MC_REFS_W-1:0] c4_count;
  logic      [MC_MEMBER_W-1:0] c4_base;
  logic        [    SLOTS-1:0] c4_slot;
  logic        [    CNT_W-1:0] c4_slot_min;
  logic        [          2:0] c4_fwd;
  logic        [    CNT_W-1:0] c4_admitted;
  logic                        c4_rel_hit;
  logic        [    CNT_W-1:0] c4_rel_total;
  logic        [    CNT_W-1:0] c4_released;
  logic                        c4_match_cur;
  logic signed [   OWED_W-1:0] c4_desc_limit;
  logic                        c4_wr_hit;
  logic        [    CNT_W-1:0] c4_slot_min_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c4_sop      <= c3_sop;
    c4_last     <= c3_last;
    c4_user     <= c3_user;
    c4_idx      <= c3_idx;
    c4_len      <= c3_len;
    c4_mapped   <= c3_mapped;
    c4_dev      <= c3_dev;

    // Pages held by the device, with the pages not yet counted, and by the
    // port
    c4_dev_pages   <= (CNT_W + 1)'(i_dev_pages[c3_dev]) + (CNT_W + 1)'(fwd_sum);
    c4_port_held   <= c3_port_admitted - c3_port_released;
    c4_port_read   <= c3_port_admitted;
    c4_port_wr_hit <= (c5_port_wr.port == c3_port);
    c4_alpha       <= 5'(i_cfg.alpha[c3_user.tc]);
    c4_alpha_dev   <= 5'(i_cfg.alpha[c3_user.tc]) + 5'(PORT_SHIFT);
    c4_hold        <= i_cfg.dev_share && !i_draining[c3_dev];
    c4_voq      <= c3_voq;
    c4_count    <= c3_count;
    c4_base     <= c3_base;
    c4_slot     <= c3_slot & ~i_slot_changed;
    c4_fwd      <= c3_fwd;
    if (i_copy_wr_en && (i_copy_wr_addr == c3_voq[VOQ_AW-1:0])) begin
      c4_rel_hit   <= 1'b1;
      c4_rel_total <= i_copy_wr_data;
    end else begin
      c4_rel_hit   <= c3_rel_hit;
      c4_rel_total <= c3_rel_total;
    end
    c4_slot_min <= c4_slot_min_in;

    // The copy write of the next cycle is known one cycle ahead
    c4_wr_hit <= i_copy_next_en && (i_copy_next_addr == c3_voq[VOQ_AW-1:0]);
  end

  // A VOQ holds at most one slot, so the minimum of the match is an OR
  always_comb begin
    c4_slot_min_in = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      c4_slot_min_in = c4_slot_min_in | (c3_slot[s] ? i_slot_min[s] : '0);
    end
  end

  always_comb begin
    c4_released = copy_rd_data;
    if (c4_rel_hit) begin
      c4_released = c4_rel_total;
    end
    if (c4_wr_hit) begin
      c4_released = i_copy_wr_data;
    end
  end

  assign c4_port = c4_voq[TC_W+:PORT_AW];
  assign c4_port_admitted = (c4_port_wr_hit && pw1_r.valid) ? pw1_r.count : c4_port_read;

  // Port room within the pool and within the device room. The smaller of
  // the two is the port room. Both take the free pages less the headroom,
  // of the same cycle as the class threshold, since the unused part of a
  // reservation is kept by the class threshold alone.
  assign c4_pool_left = $signed(ROOM_W'(i_free_room)) - $signed(ROOM_W'(c4_port_held))
                      - $signed(ROOM_W'(c4_fwd_port));
  assign c4_dev_left  = $signed(ROOM_W'({i_free_room, DEV_SHIFT'(0)})) - $signed(ROOM_W'(c4_dev_pages))
                      - $signed(ROOM_W'({c4_port_held, PORT_SHIFT'(0)}));

  // Device limit while the device is not draining
  assign c4_port_pages = c4_port_held + CNT_W'(c4_fwd_port);
  assign c4_dev_full   = ({1'b0, c4_dev_pages, 1'b0} >= (CNT_W + 3)'(i_free_shared));
  assign c4_port_full  = ({1'b0, c4_port_pages, PORT_ESC'(0)} >= ESC_W'(i_free_shared));

  always_comb begin
    c4_admitted = adm_rd_data;
    if (c4_fwd[2] && w3_valid_r) begin
      c4_admitted = w3_count_r;
    end
    if (c4_fwd[1] && w2_r.valid) begin
      c4_admitted = w2_r.count;
    end
    if (c4_fwd[0] && w1_r.valid) begin
      c4_admitted = w1_r.count;
    end
  end

  // ---------------------------------------------------------------------------
  // C5: decision
  // ---------------------------------------------------------------------------

  logic                                     c5_valid;
  logic                                     c5_sop;
  logic                                     c5_last;
  user_t                                    c5_user;
  logic                                     c5_even;
  logic        [     LEN_W-1:0]             c5_len;
  logic                                     c5_mapped;
  logic        [    DEV_AW-1:0]             c5_dev;
  logic        [   PORT_AW-1:0]             c5_port;
  logic        [     VOQ_W-1:0]             c5_voq;
  logic        [ MC_REFS_W-1:0]             c5_count;
  logic        [MC_MEMBER_W-1:0]            c5_base;
  logic        [    OWED_W-1:0]             c5_count_m1;
  logic        [   CLASSES-1:0]             c5_class;
  logic                                     c5_at_limit;
  logic        [     SLOTS-1:0]             c5_slot;
  logic        [     CNT_W-1:0]             c5_slot_min;
  logic                                     c5_match_cur;
  logic                                     c5_wr_hit;
  logic        [     CNT_W-1:0]             c5_admitted;
  logic        [     CNT_W-1:0]             c5_held;
  logic        [     CNT_W-1:0]             c5_released;
  logic        [     CNT_W-1:0]             c5_thr;
  logic signed [    ROOM_W-1:0]             c5_pool_thr;
  logic signed [    ROOM_W-1:0]             c5_dev_thr;
  logic                                     c5_dev_ok;
  logic                                     c5_port_match_cur;
  logic        [     CNT_W-1:0]             c5_port_admitted;
  logic signed [    OWED_W-1:0]             c5_lim_uc;
  logic signed [    OWED_W-1:0]             c5_lim_mc;
  logic signed [    OWED_W-1:0]             c5_lim_mc_desc;

  // Current packet
  logic                                     pkt_admit_r;
  logic                                     pkt_mc_r;
  logic                                     pkt_trunc_r;
  logic        [   CLASSES-1:0]             pkt_class_r;
  logic        [ MC_REFS_W-1:0]             pkt_count_r;
  logic        [MC_MEMBER_W-1:0]            pkt_base_r;
  logic        [     SLOTS-1:0]             pkt_slot_r;
  logic        [     VOQ_W-1:0]             pkt_voq_r;
  logic        [    DEV_AW-1:0]             pkt_dev_r;
  logic        [    PORT_W-1:0]             pkt_src_r;

  // Latest counts of the current unicast VOQ. The held pages take a release
  // one cycle after cur_released_r does, which only overstates them.
  logic                                     cur_valid_r;
  logic        [    VOQ_AW-1:0]             cur_voq_r;
  logic        [     CNT_W-1:0]             cur_admitted_r;
  logic        [     CNT_W-1:0]             cur_held_r;
  logic        [     CNT_W-1:0]             cur_released_r;
  logic        [     CNT_W-1:0]             cur_released_less_r;
  logic        [     CNT_W-1:0]             cur_released_more_r;
  logic                                     cur_wr_hit_r;
  logic        [     CNT_W-1:0]             cur_admitted_next;
  logic        [     CNT_W-1:0]             cur_released_next;
  logic        [     CNT_W-1:0]             cur_held_next;

  // Latest admitted total of the current packet's port
  logic        [   PORT_AW-1:0]             cur_port_r;
  logic        [     CNT_W-1:0]             cur_port_admitted_r;
  logic        [     CNT_W-1:0]             cur_port_admitted_next;

  // Counters checked here
  logic signed [    OWED_W-1:0]             owed_r;
  logic signed [    OWED_W-1:0]             owed_step_r;
  logic        [   MC_REFS_W:0]             owed_dec_r;
  logic        [   CLASSES-1:0][ CNT_W-1:0] mc_pages_r;
  logic        [   CLASSES-1:0][OWED_W-1:0] mc_descs_r;
  logic        [   CLASSES-1:0][ CNT_W-1:0] mc_pages_next;
  logic        [   CLASSES-1:0][OWED_W-1:0] mc_descs_next;
  logic        [   CLASSES-1:0][ CNT_W-1:0] mc_page_lim_r;

  // The packet ahead in C5 becomes the current one, so compare against it
  logic                                     cur_valid_next;
  logic        [    VOQ_AW-1:0]             cur_voq_next;
  logic        [   PORT_AW-1:0]             cur_port_next;
  logic        [    DEV_AW-1:0]             cur_dev_next;

  assign cur_valid_next    = (c5_valid && c5_sop) ? (c5_mapped && !c5_user.mc) : cur_valid_r;
  assign cur_voq_next      = (c5_valid && c5_sop) ? c5_voq[VOQ_AW-1:0] : cur_voq_r;
  assign cur_port_next     = (c5_valid && c5_sop) ? c5_port : cur_port_r;
  assign cur_dev_next      = (c5_valid && c5_sop) ? c5_dev : pkt_dev_r;
  assign c4_match_cur      = cur_valid_next && (cur_voq_next == c4_voq[VOQ_AW-1:0]);
  assign c4_port_match_cur = cur_valid_next && (cur_port_next == c4_port);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_valid <= 1'b0;
    end else begin
      c5_valid <= c4_valid;
    end
  end

  assign c4_desc_limit = $signed(OWED_W'(i_cfg.mc_desc_limit[c4_user.tc]));

  always_ff @(posedge i_clk) begin
    c5_sop <= c4_sop;
    c5_last <= c4_last;
    c5_user <= c4_user;
    c5_even <= !c4_idx[0];
    c5_len <= c4_len;
    c5_mapped <= c4_mapped;
    c5_dev <= c4_dev;
    c5_port <= c4_port;
    c5_voq <= c4_voq;
    c5_count <= c4_count;
    c5_base <= c4_base;
    c5_count_m1 <= OWED_W'(c4_count) - 1'b1;
    c5_class <= CLASSES'(1'b1) << c4_user.tc;
    c5_at_limit <= (c4_idx == IDX_W'(MAX_PKT_BEATS - 1)) && !c4_last;
    c5_slot <= c4_slot & ~i_slot_changed;
    c5_slot_min <= c4_slot_min;
    c5_match_cur <= c4_match_cur;
    c5_wr_hit <= i_copy_next_en && (i_copy_next_addr == c4_voq[VOQ_AW-1:0]);
    c5_admitted <= c4_admitted;
    c5_port_match_cur <= c4_port_match_cur;
    c5_port_admitted <= c4_port_admitted;
    c5_held <= c4_admitted - c4_released;
    c5_released <= c4_released;
    c5_thr <= i_thr[c4_user.tc];
    c5_pool_thr <= i_cfg.dev_share ? (c4_pool_left >>> c4_alpha) : ROOM_MAX;
    c5_dev_thr <= i_cfg.dev_share ? (c4_dev_left >>> c4_alpha_dev) : ROOM_MAX;
    c5_dev_ok <= !(c4_hold && c4_dev_full && c4_port_full);
    c5_lim_uc <= i_desc_base - OWED_W'(1);
    c5_lim_mc <= i_desc_base - $signed(OWED_W'(c4_count));
    c5_lim_mc_desc <= c4_desc_limit - $signed(OWED_W'(c4_count));

    // The owed count takes the packet's need and the descriptors given
    // back as one step, so that either outcome is a single add
    owed_step_r <= $signed(OWED_W'(c4_user.mc ? c4_count : MC_REFS_W'(1))) - $signed(OWED_W'(i_owed_dec));
  end

  // Multicast page limit of each class
  always_ff @(posedge i_clk) begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      mc_page_lim_r[c] <= (i_cfg.mc_page_limit[c] < i_thr[c]) ? i_cfg.mc_page_limit[c] : i_thr[c];
    end
  end

  // Packet start
  logic                        sop;
  logic                        uc_dest;
  logic                        mc_dest;
  logic        [    CNT_W-1:0] admitted;
  logic        [    CNT_W-1:0] port_admitted;
  logic                        rsv_hit;
  logic                        below_min;
  logic                        below_thr;
  logic        [  CLASSES-1:0] mc_page_below;
  logic        [  CLASSES-1:0] mc_desc_within;
  logic                        page_ok;
  logic                        desc_ok;
  logic                        admit;
  logic        [MC_REFS_W-1:0] need;

  // Later beats
  logic                        cont;
  logic                        live;
  logic                        abort_now;
  logic                        send;
  logic                        page;
  logic                        eop;

  // Count updates
  logic                        uc_wr;
  logic signed [          7:0] uc_delta;
  logic                        mc_upd;

  assign sop      = c5_valid && c5_sop;
  assign uc_dest  = c5_mapped && !c5_user.mc;
  assign mc_dest  = c5_user.mc && (c5_count != '0);
  assign admitted = c5_match_cur ? cur_admitted_r : c5_admitted;
  assign rsv_hit  = |(c5_slot & ~i_slot_changed);
  assign need     = c5_user.mc ? c5_count : MC_REFS_W'(1);

  // Both held counts are compared, and the match picks a result
  assign below_min = c5_match_cur ? (cur_held_r < c5_slot_min) : (c5_held < c5_slot_min);
  assign below_thr = c5_match_cur
                   ? ((cur_held_r < c5_thr) && below_room(cur_held_r, c5_pool_thr) && below_room(cur_held_r, c5_dev_thr))
                   : ((c5_held < c5_thr) && below_room(c5_held, c5_pool_thr) && below_room(c5_held, c5_dev_thr));

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      mc_page_below[c]  = (mc_pages_r[c] < mc_page_lim_r[c]);
      mc_desc_within[c] = ($signed(mc_descs_r[c]) <= c5_lim_mc_desc);
    end
  end

  always_comb begin
    if (c5_user.mc) begin
      page_ok = |(c5_class & mc_page_below);
      desc_ok = (owed_r <= c5_lim_mc) && (|(c5_class & mc_desc_within));
    end else begin
      page_ok = (rsv_hit && below_min) || (below_thr && c5_dev_ok);
      desc_ok = (owed_r <= c5_lim_uc);
    end
  end

  assign admit     = sop && (uc_dest || mc_dest) && page_ok && desc_ok;
  assign cont      = c5_valid && !c5_sop;
  assign live      = pkt_admit_r && !pkt_trunc_r;
  assign abort_now = cont && live && c5_at_limit;
  assign send      = admit || (cont && live);
  assign page      = send && c5_even;
  assign eop       = send && (c5_last || abort_now);

  assign uc_wr     = (admit && !c5_user.mc) || (cont && live && !pkt_mc_r && (page || abort_now));
  assign uc_delta  = abort_now ? PAGES_DOWN : PAGE_UP;
  assign mc_upd    = (admit && c5_user.mc) || (cont && live && pkt_mc_r && (page || abort_now));

  assign c5_wr_voq   = c5_sop ? c5_voq[VOQ_AW-1:0] : cur_voq_r;
  assign c5_wr.valid = uc_wr;
  assign c5_wr.voq   = c5_wr_voq;
  assign c5_wr.count = (sop ? admitted : cur_admitted_r) + $unsigned(CNT_W'(uc_delta));

  assign port_admitted    = c5_port_match_cur ? cur_port_admitted_r : c5_port_admitted;
  assign c5_port_wr.valid = uc_wr;
  assign c5_port_wr.port  = c5_sop ? c5_port : cur_port_r;
  assign c5_port_wr.count = (sop ? port_admitted : cur_port_admitted_r) + $unsigned(CNT_W'(uc_delta));

  assign port_adm_wr_en   = i_init_valid ? ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS)) : pw1_r.valid;
  assign port_adm_wr_addr = i_init_valid ? i_init_addr[PORT_AW-1:0] : pw1_r.port;
  assign port_adm_wr_data = i_init_valid ? '0 : pw1_r.count;

  assign adm_wr_en   = i_init_valid ? ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS)) : w1_r.valid;
  assign adm_wr_addr = i_init_valid ? i_init_addr[VOQ_AW-1:0] : w1_r.voq;
  assign adm_wr_data = i_init_valid ? '0 : w1_r.count;

  // ---------------------------------------------------------------------------
  // Pages missed by the device and port reads
  // ---------------------------------------------------------------------------

  // The device count read in C3 lacks the pages of C5 in the last cycle, in
  // this one and in the next, and the port totals lack the last two of
  // these. The beat now in C4 decides in the next cycle. A unicast start
  // counts as a page whether or not it is admitted, and so does every even
  // beat of the current unicast packet, which only overstates the pages
  // held, as do aborts and releases not yet counted.
  logic               c5_page_now;
  logic [ DEV_AW-1:0] c5_page_dev;
  logic [DEVICES-1:0] c5_page_dev_oh;
  logic               c4_page_next;
  logic [ DEV_AW-1:0] c4_page_dev;
  logic [PORT_AW-1:0] c4_page_port;
  logic [ DEV_AW-1:0] adm_dev_r;
  logic [        2:0] fwd_dev;
  logic [        1:0] fwd_port;

  assign c5_page_now = c5_valid && (c5_sop ? (c5_mapped && !c5_user.mc)
                                           : (pkt_admit_r && !pkt_trunc_r && !pkt_mc_r && c5_even));
  assign c5_page_dev = c5_sop ? c5_dev : pkt_dev_r;
  assign c5_page_dev_oh = DEVICES'(1'b1) << c5_page_dev;

  assign c4_page_next = c4_valid && (c4_sop ? (c4_mapped && !c4_user.mc) : (!c4_idx[0] && cur_valid_next));
  assign c4_page_dev  = c4_sop ? c4_dev : cur_dev_next;
  assign c4_page_port = c4_sop ? c4_port : cur_port_next;

  assign fwd_dev = {
    o_dev_adm_valid && !o_dev_adm_abort && (adm_dev_r == c3_dev),
    c5_page_now && (c5_page_dev == c3_dev),
    c4_page_next && (c4_page_dev == c3_dev)
  };
  assign fwd_port = {c5_page_now && (c5_port_wr.port == c3_port), c4_page_next && (c4_page_port == c3_port)};

  // The port's missed pages join the device sum at the weight of the port
  // pages, so that the device room takes no further operand in C4
  assign fwd_sum = 3'(fwd_dev[0]) + 3'(fwd_dev[1]) + 3'(fwd_dev[2])
                 + 3'({fwd_port[0], PORT_SHIFT'(0)}) + 3'({fwd_port[1], PORT_SHIFT'(0)});

  always_ff @(posedge i_clk) begin
    adm_dev_r   <= c5_page_dev;
    c4_fwd_port <= 2'(fwd_port[0]) + 2'(fwd_port[1]);
  end

  // Decisions go straight to the decision FIFO
  assign o_dec_valid = c5_valid;
  assign o_dec_send  = send;
  assign o_dec_sop   = c5_sop;
  assign o_dec_eop   = eop;
  assign o_dec_abort = abort_now;
  assign o_dec_page  = page;

  // ---------------------------------------------------------------------------
  // C5: current VOQ
  // ---------------------------------------------------------------------------

  // The held pages of the current VOQ follow its releases, because packets
  // to one VOQ may keep it current for any length of time. Every candidate
  // is formed from flops, and the decision only picks one.
  logic [CNT_W-1:0] c5_admitted_up;
  logic [CNT_W-1:0] cur_admitted_up;
  logic [CNT_W-1:0] cur_admitted_down;
  logic [CNT_W-1:0] c5_held_up;
  logic [CNT_W-1:0] cur_held_same;
  logic [CNT_W-1:0] cur_held_up;
  logic [CNT_W-1:0] cur_held_down;
  logic             cur_wr_hit;
  logic             pick_cur;
  logic             pick_cur_up;
  logic             pick_cur_down;
  logic             pick_c5;
  logic             pick_c5_up;

  assign c5_admitted_up    = c5_admitted + 1'b1;
  assign cur_admitted_up   = cur_admitted_r + 1'b1;
  assign cur_admitted_down = cur_admitted_r - CNT_W'(MAX_PKT_PAGES);
  assign c5_held_up        = c5_held + 1'b1;
  assign cur_held_same     = cur_admitted_r - cur_released_r;
  assign cur_held_up       = cur_admitted_r - cur_released_less_r;
  assign cur_held_down     = cur_admitted_r - cur_released_more_r;
  assign cur_wr_hit        = sop ? c5_wr_hit : cur_wr_hit_r;

  assign pick_c5_up    = sop && !c5_match_cur && admit;
  assign pick_c5       = sop && !c5_match_cur && !admit;
  assign pick_cur_up   = (sop && c5_match_cur && admit) || (!sop && uc_wr && !abort_now);
  assign pick_cur_down = !sop && uc_wr && abort_now;
  assign pick_cur      = !(pick_c5_up || pick_c5 || pick_cur_up || pick_cur_down);

  assign cur_admitted_next = gate_cnt(pick_c5_up, c5_admitted_up) | gate_cnt(pick_c5, c5_admitted)
                           | gate_cnt(pick_cur_up, cur_admitted_up)
                           | gate_cnt(pick_cur_down, cur_admitted_down)
                           | gate_cnt(pick_cur, cur_admitted_r);
  assign cur_held_next = gate_cnt(pick_c5_up, c5_held_up) | gate_cnt(pick_c5, c5_held)
                       | gate_cnt(pick_cur_up, cur_held_up) | gate_cnt(pick_cur_down, cur_held_down)
                       | gate_cnt(pick_cur, cur_held_same);

  always_comb begin
    cur_released_next = (sop && !c5_match_cur) ? c5_released : cur_released_r;
    if (i_copy_wr_en && cur_wr_hit) begin
      cur_released_next = i_copy_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_r                <= '0;
      w2_r                <= '0;
      w3_valid_r          <= 1'b0;
      cur_valid_r         <= 1'b0;
      cur_admitted_r      <= '0;
      cur_released_r      <= '0;
      cur_released_less_r <= '0;
      cur_released_more_r <= '0;
      cur_held_r          <= '0;
      cur_wr_hit_r        <= 1'b0;
      pkt_admit_r         <= 1'b0;
      pkt_trunc_r         <= 1'b0;
      pkt_mc_r            <= 1'b0;
      pkt_slot_r          <= '0;
      owed_r              <= '0;
      owed_dec_r          <= '0;
      mc_pages_r          <= '0;
      mc_descs_r          <= '0;
    end else begin
      w1_r <= c5_wr;
      w2_r <= w1_r;
      w3_valid_r <= w2_r.valid;

      if (sop) begin
        cur_valid_r <= uc_dest;
        cur_voq_r   <= c5_voq[VOQ_AW-1:0];
        pkt_admit_r <= admit;
        pkt_trunc_r <= 1'b0;
        pkt_mc_r    <= c5_user.mc;
        pkt_slot_r  <= (admit && !c5_user.mc) ? (c5_slot & ~i_slot_changed) : '0;
      end else begin
        if (abort_now) begin
          pkt_trunc_r <= 1'b1;
        end
        pkt_slot_r <= pkt_slot_r & ~i_slot_changed;
      end

      cur_admitted_r      <= cur_admitted_next;
      cur_released_r      <= cur_released_next;
      cur_released_less_r <= cur_released_next - 1'b1;
      cur_released_more_r <= cur_released_next + CNT_W'(MAX_PKT_PAGES);
      cur_held_r          <= cur_held_next;
      cur_wr_hit_r        <= i_copy_next_en && (i_copy_next_addr == cur_voq_next);

      // Descriptors given back count one cycle late, which only overstates
      // what is owed
      owed_dec_r <= i_owed_dec;
      owed_r     <= $signed(gate_owed(admit, $unsigned(owed_r + owed_step_r))
                  | gate_owed(!admit, $unsigned(owed_r - $signed(OWED_W'(owed_dec_r)))));

      mc_pages_r <= mc_pages_next;
      mc_descs_r <= mc_descs_next;
    end
  end

  // ---------------------------------------------------------------------------
  // C5: current port
  // ---------------------------------------------------------------------------

  // The admitted total of the current packet's port is kept as for the
  // current VOQ, so that the next packet to the port continues from it
  logic [CNT_W-1:0] c5_port_up;
  logic [CNT_W-1:0] cur_port_up;
  logic [CNT_W-1:0] cur_port_down;
  logic             pick_port_same;
  logic             pick_port_up;
  logic             pick_port_down;
  logic             pick_port_c5;
  logic             pick_port_c5_up;

  assign c5_port_up    = c5_port_admitted + 1'b1;
  assign cur_port_up   = cur_port_admitted_r + 1'b1;
  assign cur_port_down = cur_port_admitted_r - CNT_W'(MAX_PKT_PAGES);

  assign pick_port_c5_up = sop && !c5_port_match_cur && admit;
  assign pick_port_c5    = sop && !c5_port_match_cur && !admit;
  assign pick_port_up    = (sop && c5_port_match_cur && admit) || (!sop && uc_wr && !abort_now);
  assign pick_port_down  = !sop && uc_wr && abort_now;
  assign pick_port_same  = !(pick_port_c5_up || pick_port_c5 || pick_port_up || pick_port_down);

  assign cur_port_admitted_next = gate_cnt(pick_port_c5_up, c5_port_up) | gate_cnt(pick_port_c5, c5_port_admitted)
                                | gate_cnt(pick_port_up, cur_port_up) | gate_cnt(pick_port_down, cur_port_down)
                                | gate_cnt(pick_port_same, cur_port_admitted_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw1_r               <= '0;
      pw2_r               <= '0;
      cur_port_admitted_r <= '0;
    end else begin
      pw1_r               <= c5_port_wr;
      pw2_r               <= pw1_r;
      cur_port_admitted_r <= cur_port_admitted_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sop) begin
      cur_port_r <= c5_port;
    end
  end

  // ---------------------------------------------------------------------------
  // C5: multicast counts
  // ---------------------------------------------------------------------------

  // Each class forms its count with and without this cycle's update, and the
  // decision picks one, to keep the adders off the decision path. A release
  // step comes with its own combined forms from the release pipeline.
  logic [  CLASSES-1:0]             mc_class;
  logic [  CLASSES-1:0]             mc_take;
  logic [  CLASSES-1:0][ CNT_W-1:0] mc_pages_with;
  logic [  CLASSES-1:0][ CNT_W-1:0] mc_pages_rest;
  logic [  CLASSES-1:0][OWED_W-1:0] mc_descs_with;
  logic [  CLASSES-1:0][OWED_W-1:0] mc_descs_rest;
  logic [    CNT_W-1:0] page_step;
  logic [    CNT_W-1:0] page_rel_step;
  logic [   OWED_W-1:0] desc_step;
  logic [   OWED_W-1:0] desc_rel_step;

  always_comb begin
    mc_class      = sop ? c5_class : pkt_class_r;
    page_step     = abort_now ? $unsigned(CNT_W'(PAGES_DOWN)) : CNT_W'(1);
    page_rel_step = abort_now ? i_rel_step_down : i_rel_step_up;
    if (c5_sop) begin
      desc_step     = OWED_W'(c5_count);
      desc_rel_step = c5_count_m1;
    end else if (abort_now) begin
      desc_step     = -OWED_W'(pkt_count_r);
      desc_rel_step = ~OWED_W'(pkt_count_r);
    end else begin
      desc_step     = '0;
      desc_rel_step = '1;
    end

    for (int unsigned c = 0; c < CLASSES; c++) begin
      mc_take[c]       = mc_upd && mc_class[c];
      mc_pages_with[c] = mc_pages_r[c] + (i_mc_rel[c] ? page_rel_step : page_step);
      mc_pages_rest[c] = mc_pages_r[c] + (i_mc_rel[c] ? i_rel_step : '0);
      mc_descs_with[c] = mc_descs_r[c] + (i_mc_rel[c] ? desc_rel_step : desc_step);
      mc_descs_rest[c] = mc_descs_r[c] - OWED_W'(i_mc_rel[c]);
      mc_pages_next[c] = gate_cnt(mc_take[c], mc_pages_with[c]) | gate_cnt(!mc_take[c], mc_pages_rest[c]);
      mc_descs_next[c] = gate_owed(mc_take[c], mc_descs_with[c]) | gate_owed(!mc_take[c], mc_descs_rest[c]);
    end
  end

  // Packet record fields
  always_ff @(posedge i_clk) begin
    w3_count_r <= w2_r.count;
    if (sop) begin
      pkt_class_r <= c5_class;
      pkt_count_r <= c5_count;
      pkt_base_r  <= c5_base;
      pkt_voq_r   <= c5_user.mc ? {VOQ_PORT_W'(0), c5_user.tc} : c5_voq;
      pkt_dev_r   <= c5_dev;
      pkt_src_r   <= c5_user.src_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec_valid <= 1'b0;
      o_dev_adm_valid   <= 1'b0;
      o_dev_start_valid <= 1'b0;
      o_page_inc  <= 1'b0;
      o_slot_upd  <= 1'b0;
      o_refused   <= 1'b0;
      o_drops     <= '0;
    end else begin
      o_rec_valid            <= eop;
      o_dev_adm_valid        <= uc_wr;
      o_dev_start_valid      <= admit && !c5_user.mc;
      o_page_inc             <= page;
      o_slot_upd             <= uc_wr && (sop ? rsv_hit : |pkt_slot_r);
      o_refused              <= sop && !admit;

      o_drops                <= '0;
      o_drops.drop_unmapped  <= sop && !c5_user.mc && !c5_mapped;
      o_drops.drop_mc_empty  <= sop && c5_user.mc && (c5_count == '0);
      o_drops.drop_admission <= sop && (uc_dest || mc_dest) && !page_ok;
      o_drops.drop_no_desc   <= sop && (uc_dest || mc_dest) && page_ok && !desc_ok;
      o_drops.drop_oversize  <= abort_now;
    end
  end

  always_ff @(posedge i_clk) begin
    o_slot_oh    <= sop ? (c5_slot & ~i_slot_changed) : (pkt_slot_r & ~i_slot_changed);
    o_slot_delta <= uc_delta;

    o_dev_adm_oh     <= c5_page_dev_oh;
    o_dev_adm_abort  <= abort_now;
    o_dev_start_port <= c5_voq[TC_W+:PORT_AW];
    o_dev_start_dev  <= c5_dev;

    if (sop) begin
      o_rec.mc       <= c5_user.mc;
      o_rec.voq      <= c5_user.mc ? {VOQ_PORT_W'(0), c5_user.tc} : c5_voq;
      o_rec.src_port <= c5_user.src_port;
      o_rec.refs     <= need;
      o_rec.base     <= c5_base;
      o_rec_need     <= need;
    end else begin
      o_rec.mc       <= pkt_mc_r;
      o_rec.voq      <= pkt_voq_r;
      o_rec.src_port <= pkt_src_r;
      o_rec.refs     <= pkt_mc_r ? pkt_count_r : MC_REFS_W'(1);
      o_rec.base     <= pkt_base_r;
      o_rec_need     <= pkt_mc_r ? pkt_count_r : MC_REFS_W'(1);
    end
    o_rec.first_page <= '0;
    o_rec.length     <= c5_len;
    o_rec.pages      <= '0;
    o_rec_aborted    <= abort_now;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_table_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_rd |-> !c0_valid);

  a_one_slot_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_valid |-> $onehot0(c3_slot));

  // A port total that missed a page shows here as a wrapped difference
  a_port_held_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && c4_sop && c4_mapped && !c4_user.mc) |-> (c4_port_held <= {1'b1, PAGE_W'(0)}));

  a_owed_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r >= 0);

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c0_valid && c0_last) |-> ((c0_keep & (c0_keep + 1'b1)) == '0) && (c0_keep != '0));

  a_full_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c0_valid && !c0_last) |-> (c0_keep == '1));
`endif

endmodule
