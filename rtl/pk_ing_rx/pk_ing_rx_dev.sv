// =============================================================================
// pk_ing_rx_dev.sv : unicast pages held per destination device
// =============================================================================

module pk_ing_rx_dev
  import pk_pkg::*;
#(
  parameter  build_t      BUILD     = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW   = 13,
  localparam int unsigned DEVICES   = BUILD.devices,
  localparam int unsigned DEV_AW    = $clog2(BUILD.devices),
  localparam int unsigned DEV_CNT_W = PAGE_W + 1,
  localparam int unsigned PORT_AW   = $clog2(BUILD.voq_ports)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,

  // Admitted unicast pages, one cycle after the decision
  input logic               i_adm_valid,
  input logic [DEVICES-1:0] i_adm_dev_oh,
  input logic               i_adm_abort,

  // Admitted unicast packet starts, for the device of each VOQ port
  input logic               i_start_valid,
  input logic [PORT_AW-1:0] i_start_port,
  input logic [ DEV_AW-1:0] i_start_dev,

  // Releases from pk_buf
  input logic      i_page_rel_valid,
  input page_rel_t i_page_rel,

  // Pages held per device, and the devices whose pages are being released
  output logic [DEVICES-1:0][DEV_CNT_W-1:0] o_dev_pages,
  output logic [DEVICES-1:0]                o_draining
);

  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned STEP_W = DEV_CNT_W + 1;

  // A device drains while pk_buf releases at least half the pages admitted
  // for it. Its excess of admitted pages over twice the released ones stops
  // at zero and at the top of its range, and marks the device as draining
  // while it is below 128. A smaller lead lets the bursts of a served device
  // that are taken before its releases catch up count as a block.
  localparam int unsigned EXCESS_W = 8;
  localparam int unsigned EXCESS_LIMIT = 128;
  localparam int unsigned XSTEP_W = 10;

  localparam logic signed [XSTEP_W-1:0] XPAGE_UP = XSTEP_W'(1);
  localparam logic signed [XSTEP_W-1:0] XPAGES_DOWN = -XSTEP_W'(MAX_PKT_PAGES);

  localparam logic signed [STEP_W-1:0] PAGE_UP = STEP_W'(1);
  localparam logic signed [STEP_W-1:0] PAGES_DOWN = -STEP_W'(MAX_PKT_PAGES);

  // ---------------------------------------------------------------------------
  // Device of each VOQ port
  // ---------------------------------------------------------------------------

  // A VOQ port changes device only once it is empty, so the device written
  // by its latest packet start is the one its releases were counted to
  logic               port_wr_en;
  logic [PORT_AW-1:0] port_wr_addr;
  logic [ DEV_AW-1:0] port_wr_data;
  logic [ DEV_AW-1:0] port_rd_data;
  logic               rel_take;

  always_comb begin
    port_wr_en   = i_start_valid;
    port_wr_addr = i_start_port;
    port_wr_data = i_start_dev;
    if (i_init_valid) begin
      port_wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS));
      port_wr_addr = i_init_addr[PORT_AW-1:0];
      port_wr_data = '0;
    end
  end

  assign rel_take = i_page_rel_valid && !i_page_rel.mc && (i_page_rel.pages != '0);

  pk_ram_1r1w #(
    .WIDTH(DEV_AW),
    .DEPTH(VOQ_PORTS)
  ) u_port_dev (
    .i_clk    (i_clk),
    .i_wr_en  (port_wr_en),
    .i_wr_addr(port_wr_addr),
    .i_wr_data(port_wr_data),
    .i_rd_en  (rel_take),
    .i_rd_addr(i_page_rel.voq[TC_W+:PORT_AW]),
    .o_rd_data(port_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Release events
  // ---------------------------------------------------------------------------

  // The table answers two cycles after the read. The steps of the release
  // alone and with an admitted page or an abort are formed here, so that
  // each count takes a single adder.
  logic                          q0_valid;
  logic        [PKT_PAGES_W-1:0] q0_pages;
  logic                          q1_valid;
  logic        [PKT_PAGES_W-1:0] q1_pages;
  logic                          rel_valid_r;
  logic        [    DEVICES-1:0] rel_dev_oh_r;
  logic signed [     STEP_W-1:0] rel_step_r;
  logic signed [     STEP_W-1:0] rel_step_up_r;
  logic signed [     STEP_W-1:0] rel_step_down_r;
  logic signed [    XSTEP_W-1:0] rel_excess_r;
  logic signed [    XSTEP_W-1:0] rel_excess_up_r;
  logic signed [    XSTEP_W-1:0] rel_excess_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q0_valid    <= 1'b0;
      q1_valid    <= 1'b0;
      rel_valid_r <= 1'b0;
    end else begin
      q0_valid    <= rel_take;
      q1_valid    <= q0_valid;
      rel_valid_r <= q1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    q0_pages        <= i_page_rel.pages;
    q1_pages        <= q0_pages;
    rel_dev_oh_r    <= DEVICES'(1'b1) << port_rd_data;
    rel_step_r      <= -$signed(STEP_W'(q1_pages));
    rel_step_up_r   <= PAGE_UP - $signed(STEP_W'(q1_pages));
    rel_step_down_r <= PAGES_DOWN - $signed(STEP_W'(q1_pages));

    // A released page weighs twice an admitted one in the excess
    rel_excess_r      <= -$signed(XSTEP_W'({q1_pages, 1'b0}));
    rel_excess_up_r   <= XPAGE_UP - $signed(XSTEP_W'({q1_pages, 1'b0}));
    rel_excess_down_r <= XPAGES_DOWN - $signed(XSTEP_W'({q1_pages, 1'b0}));
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic signed [STEP_W-1:0] adm_step;

  assign adm_step = i_adm_abort ? PAGES_DOWN : PAGE_UP;

  function automatic logic signed [STEP_W-1:0] pick_step(logic adm_hit, logic rel_hit);
    logic signed [STEP_W-1:0] step;
    case ({adm_hit, rel_hit})
      2'b11:   step = i_adm_abort ? rel_step_down_r : rel_step_up_r;
      2'b10:   step = adm_step;
      2'b01:   step = rel_step_r;
      default: step = '0;
    endcase
    return step;
  endfunction

  function automatic logic signed [XSTEP_W-1:0] pick_excess(logic adm_hit, logic rel_hit);
    logic signed [XSTEP_W-1:0] step;
    case ({adm_hit, rel_hit})
      2'b11:   step = i_adm_abort ? rel_excess_down_r : rel_excess_up_r;
      2'b10:   step = i_adm_abort ? XPAGES_DOWN : XPAGE_UP;
      2'b01:   step = rel_excess_r;
      default: step = '0;
    endcase
    return step;
  endfunction

  // With no unicast page held anywhere every device count must be zero, so
  // a count left high by a VOQ port moved against the procedure of the
  // interface specification, section 7.1, is cleared there
  logic                 resync;
  logic [DEV_CNT_W-1:0] total_r;

  assign resync = (total_r == '0) && !i_adm_valid && !rel_valid_r;

  logic [DEVICES-1:0][EXCESS_W-1:0] excess_r;

  for (genvar d = 0; d < DEVICES; d++) begin : g_dev
    logic                      adm_hit;
    logic                      rel_hit;
    logic signed [ STEP_W-1:0] next;
    logic signed [XSTEP_W-1:0] excess_next;

    assign adm_hit = i_adm_valid && i_adm_dev_oh[d];
    assign rel_hit = rel_valid_r && rel_dev_oh_r[d];
    assign next = $signed({1'b0, o_dev_pages[d]}) + pick_step(adm_hit, rel_hit);
    assign excess_next = $signed(XSTEP_W'(excess_r[d])) + pick_excess(adm_hit, rel_hit);

    // A count stops at zero. It can only go below after such a move, and
    // the excess is cleared with it.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_dev_pages[d] <= '0;
        excess_r[d]    <= '0;
        o_draining[d]  <= 1'b1;
      end else begin
        if (resync || next[STEP_W-1]) begin
          o_dev_pages[d] <= '0;
        end else begin
          o_dev_pages[d] <= next[DEV_CNT_W-1:0];
        end

        if (resync || next[STEP_W-1] || excess_next[XSTEP_W-1]) begin
          excess_r[d] <= '0;
        end else if (excess_next[EXCESS_W]) begin
          excess_r[d] <= '1;
        end else begin
          excess_r[d] <= excess_next[EXCESS_W-1:0];
        end

        o_draining[d] <= (excess_r[d] < EXCESS_W'(EXCESS_LIMIT));
      end
    end
  end

  logic signed [STEP_W-1:0] total_next;

  assign total_next = $signed({1'b0, total_r}) + pick_step(i_adm_valid, rel_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r <= '0;
    end else if (total_next[STEP_W-1]) begin
      total_r <= '0;
    end else begin
      total_r <= total_next[DEV_CNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_adm_one_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid |-> $onehot(i_adm_dev_oh));

  a_no_start_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> !i_init_valid);

  a_total_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !total_next[STEP_W-1]);

  for (genvar d = 0; d < DEVICES; d++) begin : g_check
    a_excess_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) DEV_CNT_W'(excess_r[d]) <= o_dev_pages[d]);
  end
`endif

endmodule
