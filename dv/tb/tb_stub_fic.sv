// =============================================================================
// tb_stub_fic.sv : behavioural device for the testbench self-test
// =============================================================================

module tb_stub_fic
  import pk_pkg::*;
  import tb_pkg::*;
  import tb_stub_pkg::*;
#(
  parameter topology_e TOPOLOGY = TOPO_FABRIC,
  parameter profile_e  PROFILE  = PROFILE_FULL,
  localparam build_t      BUILD = make_build(TOPOLOGY, PROFILE),
  localparam int unsigned LINKS = BUILD.links
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_ing_tvalid,
  output logic                         o_ing_tready,
  input  logic [BEAT_W-1:0]            i_ing_tdata,
  input  logic [BEAT_BYTES-1:0]        i_ing_tkeep,
  input  logic                         i_ing_tlast,
  input  logic [ING_TUSER_W-1:0]       i_ing_tuser,
  output logic                         o_egr_tvalid,
  input  logic                         i_egr_tready,
  output logic [BEAT_W-1:0]            o_egr_tdata,
  output logic [BEAT_BYTES-1:0]        o_egr_tkeep,
  output logic                         o_egr_tlast,
  output logic [EGR_TUSER_W-1:0]       o_egr_tuser,
  input  logic [EGR_PORTS-1:0]         i_egr_xoff,
  output logic [LINKS-1:0][WORD_W-1:0] o_tx_data,
  output logic [LINKS-1:0]             o_tx_valid,
  input  logic [LINKS-1:0]             i_tx_ready,
  input  logic [LINKS-1:0]             i_link_up,
  input  logic [LINKS-1:0][WORD_W-1:0] i_rx_data,
  input  logic [LINKS-1:0]             i_rx_valid,
  input  logic                         i_pclk,
  input  logic                         i_presetn,
  input  logic                         i_psel,
  input  logic                         i_penable,
  input  logic                         i_pwrite,
  input  logic [APB_ADDR_W-1:0]        i_paddr,
  input  logic [31:0]                  i_pwdata,
  input  logic [3:0]                   i_pstrb,
  input  logic [2:0]                   i_pprot,
  output logic [31:0]                  o_prdata,
  output logic                         o_pready,
  output logic                         o_pslverr,
  output logic                         o_irq
);

  stub_device dev;
  logic       ready_r = 1'b0;
  logic       tready_r = 1'b0;
  logic       egr_tvalid_r = 1'b0;
  logic       irq_r = 1'b0;
  logic [LINKS-1:0] tx_valid_r = '0;
  int         wait_r = 0;

  initial begin
    dev = new(LINKS);
    dev.buf_pages = BUILD.buf_pages;
    dev.rsv_slots = BUILD.rsv_flows;
  end

  // Gated by the reset the way the specification asks of the real device
  assign o_ing_tready = tready_r && i_rst_n;
  assign o_egr_tvalid = egr_tvalid_r && i_rst_n;
  assign o_tx_valid   = i_rst_n ? tx_valid_r : '0;
  assign o_irq        = irq_r;

  always @(posedge i_clk) begin
    bit [11:0] tx_ready;
    bit [11:0] link_up;
    bit [11:0] rx_valid;
    bit [11:0][127:0] rx_data;
    tx_ready = 12'(i_tx_ready);
    link_up = 12'(i_link_up);
    rx_valid = 12'(i_rx_valid);
    rx_data = '0;
    for (int l = 0; l < int'(LINKS); l++) rx_data[l] = i_rx_data[l];
    dev.tick(i_rst_n, i_ing_tvalid, i_ing_tdata, i_ing_tkeep, i_ing_tlast, i_ing_tuser, i_egr_tready, i_egr_xoff,
             tx_ready, link_up, rx_valid, rx_data);
  end

  // Outputs follow the object at the falling edge, apart from the call above
  always @(negedge i_clk) begin
    tready_r = dev.ing_tready;
    egr_tvalid_r = dev.egr_tvalid;
    irq_r = (dev.irq_status & pkm_dpi_reg(dev.model, 'h0404)) != 0;
    o_egr_tdata = dev.egr_tdata;
    o_egr_tkeep = dev.egr_tkeep;
    o_egr_tlast = dev.egr_tlast;
    o_egr_tuser = dev.egr_tuser;
    for (int l = 0; l < int'(LINKS); l++) begin
      tx_valid_r[l] = dev.tx_pending[l];
      o_tx_data[l] = dev.tx_word[l];
    end
  end

  // APB with a few wait states
  always @(posedge i_pclk) begin
    if (!i_presetn) begin
      ready_r <= 1'b0;
      wait_r <= 0;
    end else if (i_psel && i_penable && !ready_r) begin
      if (wait_r < 3) begin
        wait_r <= wait_r + 1;
      end else begin
        int data;
        bit ok;
        if (i_pwrite) begin
          ok = dev.apb_write(int'(i_paddr), int'(i_pwdata), int'(i_pstrb));
          data = 0;
        end else begin
          ok = dev.apb_read(int'(i_paddr), data);
        end
        o_prdata <= data;
        o_pslverr <= !ok;
        ready_r <= 1'b1;
        wait_r <= 0;
      end
    end else begin
      ready_r <= 1'b0;
      o_pslverr <= 1'b0;
    end
  end

  assign o_pready = ready_r;
endmodule
