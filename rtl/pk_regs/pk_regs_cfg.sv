// =============================================================================
// pk_regs_cfg.sv : configuration register file
// =============================================================================

module pk_regs_cfg
  import pk_pkg::*;
  import pk_regs_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  // Access, held from the request until its answer
  input  reg_addr_t   i_addr,
  input  logic [31:0] i_wdata,
  input  logic [3:0]  i_strb,
  output logic        o_hit,
  input  logic        i_write,
  input  logic        i_read,
  output logic [31:0] o_rdata,

  output regs_cfg_t   o_cfg
);

  localparam build_t FULL = make_build(TOPO_FABRIC, PROFILE_FULL);

  // BUILD register: [0] mesh, [1] reduced, [11:8] links, [23:16] devices
  localparam logic [31:0] BUILD_VALUE = {
    8'd0,
    8'(BUILD.devices),
    4'd0,
    4'(BUILD.links),
    6'd0,
    (BUILD.voqs < FULL.voqs) ? 1'b1 : 1'b0,
    (BUILD.mesh != 0) ? 1'b1 : 1'b0
  };

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] low_bits(int unsigned width);
    return (width >= 32) ? '1 : ((32'd1 << width) - 32'd1);
  endfunction

  function automatic logic in_array(int unsigned word_index, reg_addr_t base, int unsigned count);
    return (word_index >= cfg_word(base)) && (word_index < cfg_word(base) + count);
  endfunction

  // Writable bits of a word
  function automatic logic [31:0] word_mask(int unsigned word_index);
    logic [31:0] mask;
    mask = '0;
    if (word_index == cfg_word(REG_SCRATCH)) begin
      mask = '1;
    end else if (word_index == cfg_word(REG_DEV_ID)) begin
      mask = low_bits(DEV_W);
    end else if ((word_index == cfg_word(REG_PKT_OVERHEAD)) || (word_index == cfg_word(REG_SPRAY_THRESHOLD))) begin
      mask = low_bits(8);
    end else if ((word_index == cfg_word(REG_STATUS_INTERVAL)) || (word_index == cfg_word(REG_KEEPALIVE))
                 || (word_index == cfg_word(REG_LINK_CREDITS)) || (word_index == cfg_word(REG_REACH_AGE))
                 || (word_index == cfg_word(REG_LOSS_TIMEOUT)) || (word_index == cfg_word(REG_LOSS_TICK))
                 || (word_index == cfg_word(REG_SYNC_GUARD)) || (word_index == cfg_word(REG_SETUP_TIMEOUT))
                 || (word_index == cfg_word(REG_RTT_INTERVAL)) || (word_index == cfg_word(REG_REO_QUOTA))
                 || (word_index == cfg_word(REG_SETTLE_WAIT)) || (word_index == cfg_word(REG_PEER_LOSS_TICK))) begin
      mask = low_bits(16);
    end else if (word_index == cfg_word(REG_PAGE_FACTOR)) begin
      mask = low_bits(9);
    end else if (word_index == cfg_word(REG_DEV_SHARE)) begin
      mask = low_bits(1);
    end else if (word_index == cfg_word(REG_MESH_PEER)) begin
      for (int unsigned group = 0; group < 3; group++) begin
        mask = mask | (low_bits(DEV_W) << (MESH_PEER_STRIDE * group));
      end
    end else if (word_index == cfg_word(REG_ALPHA)) begin
      mask = low_bits(CLASSES * ALPHA_W);
    end else if (in_array(word_index, REG_PEER_ENABLE, PEER_WORDS)) begin
      mask = '1;
    end else if (in_array(word_index, REG_MC_PAGE_LIMIT, CLASSES)) begin
      mask = low_bits(PAGE_W + 1);
    end else if (in_array(word_index, REG_MC_DESC_LIMIT, CLASSES)) begin
      mask = low_bits(DESC_W + 1);
    end else if (in_array(word_index, REG_QUANTUM, CLASSES) || in_array(word_index, REG_PORT_RATE, EGR_PORTS)) begin
      mask = low_bits(16);
    end else if (in_array(word_index, REG_PAUSE_THRESHOLD, EGR_PORTS)) begin
      mask = low_bits(OCC_W);
    end
    return mask;
  endfunction

  function automatic logic [31:0] word_reset(int unsigned word_index);
    logic [31:0] value;
    value = '0;
    if (word_index == cfg_word(REG_ID)) begin
      value = ID_VALUE;
    end else if (word_index == cfg_word(REG_BUILD)) begin
      value = BUILD_VALUE;
    end else if (word_index == cfg_word(REG_PKT_OVERHEAD)) begin
      value = 32'(PKT_OVERHEAD_RESET);
    end else if (word_index == cfg_word(REG_STATUS_INTERVAL)) begin
      value = 32'(STATUS_INTERVAL_RESET);
    end else if (word_index == cfg_word(REG_KEEPALIVE)) begin
      value = 32'(KEEPALIVE_RESET);
    end else if (word_index == cfg_word(REG_LINK_CREDITS)) begin
      value = 32'({LINK_CTRL_CRED_RESET, LINK_DATA_CRED_RESET});
    end else if (word_index == cfg_word(REG_SPRAY_THRESHOLD)) begin
      value = 32'(SPRAY_THRESHOLD_RESET);
    end else if (word_index == cfg_word(REG_REACH_AGE)) begin
      value = 32'(REACH_AGE_RESET);
    end else if (word_index == cfg_word(REG_LOSS_TIMEOUT)) begin
      value = 32'(LOSS_TIMEOUT_RESET);
    end else if (word_index == cfg_word(REG_LOSS_TICK)) begin
      value = 32'(LOSS_TICK_RESET);
    end else if (word_index == cfg_word(REG_SYNC_GUARD)) begin
      value = 32'(SYNC_GUARD_RESET);
    end else if (word_index == cfg_word(REG_SETUP_TIMEOUT)) begin
      value = 32'(SETUP_TIMEOUT_RESET);
    end else if (word_index == cfg_word(REG_RTT_INTERVAL)) begin
      value = 32'(RTT_INTERVAL_RESET);
    end else if (word_index == cfg_word(REG_REO_QUOTA)) begin
      value = 32'(REO_QUOTA_RESET);
    end else if (word_index == cfg_word(REG_SETTLE_WAIT)) begin
      value = 32'(SETTLE_WAIT_RESET);
    end else if (word_index == cfg_word(REG_PAGE_FACTOR)) begin
      value = 32'(PAGE_FACTOR_RESET);
    end else if (word_index == cfg_word(REG_PEER_LOSS_TICK)) begin
      value = 32'(PEER_LOSS_TICK_RESET);
    end else if (word_index == cfg_word(REG_ALPHA)) begin
      value = {CLASSES{ALPHA_RESET}};
    end else if (word_index == cfg_word(REG_DEV_SHARE)) begin
      value = 32'(DEV_SHARE_RESET);
    end else if (in_array(word_index, REG_QUANTUM, CLASSES)) begin
      value = 32'(QUANTUM_RESET);
    end else if (in_array(word_index, REG_PORT_RATE, EGR_PORTS)) begin
      value = 32'(PORT_RATE_RESET);
    end else if (in_array(word_index, REG_PAUSE_THRESHOLD, EGR_PORTS)) begin
      value = 32'(PAUSE_THRESHOLD_RESET);
    end
    return value;
  endfunction

  function automatic logic [CFG_WORDS-1:0] mapped_words();
    logic [CFG_WORDS-1:0] mapped;
    for (int unsigned word_index = 0; word_index < CFG_WORDS; word_index++) begin
      mapped[word_index] = (word_mask(word_index) != '0) || (word_index == cfg_word(REG_ID)) || (word_index == cfg_word(REG_BUILD));
    end
    return mapped;
  endfunction

  localparam logic [CFG_WORDS-1:0] MAPPED = mapped_words();

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  logic [CFG_INDEX_W-1:0] addr_word;
  logic                   in_region;

  assign addr_word = i_addr[REG_SHIFT+:CFG_INDEX_W];
  assign in_region = (i_addr[APB_ADDR_W-1:REG_SHIFT+CFG_INDEX_W] == '0) && (i_addr[REG_SHIFT-1:0] == '0);
  assign o_hit     = in_region && MAPPED[addr_word];

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------

  logic [CFG_WORDS-1:0][31:0] word;

  for (genvar w = 0; w < CFG_WORDS; w++) begin : g_word
    localparam logic [31:0]            MASK  = word_mask(w);
    localparam logic [31:0]            RESET = word_reset(w);
    localparam logic [CFG_INDEX_W-1:0] WORD  = CFG_INDEX_W'(w);

    if (MASK == '0) begin : g_fixed
      assign word[w] = RESET;
    end else begin : g_stored
      logic [31:0] value_r;
      logic [31:0] merged;

      always_comb begin
        for (int unsigned b = 0; b < 4; b++) begin
          merged[8*b+:8] = i_strb[b] ? i_wdata[8*b+:8] : value_r[8*b+:8];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          value_r <= RESET;
        end else if (i_write && o_hit && (addr_word == WORD)) begin
          value_r <= merged & MASK;
        end
      end

      assign word[w] = value_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_read && o_hit) begin
      o_rdata <= word[addr_word];
    end else begin
      o_rdata <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration fields
  // ---------------------------------------------------------------------------

  always_comb begin
    o_cfg                   = '0;
    o_cfg.dev_id            = word[cfg_word(REG_DEV_ID)][DEV_W-1:0];
    o_cfg.pkt_overhead      = word[cfg_word(REG_PKT_OVERHEAD)][7:0];
    o_cfg.status_interval   = word[cfg_word(REG_STATUS_INTERVAL)][15:0];
    o_cfg.keepalive         = word[cfg_word(REG_KEEPALIVE)][15:0];
    o_cfg.link_data_credits = word[cfg_word(REG_LINK_CREDITS)][7:0];
    o_cfg.link_ctrl_credits = word[cfg_word(REG_LINK_CREDITS)][15:8];
    o_cfg.spray_threshold   = word[cfg_word(REG_SPRAY_THRESHOLD)][7:0];
    o_cfg.reach_age         = word[cfg_word(REG_REACH_AGE)][15:0];
    o_cfg.loss_timeout      = word[cfg_word(REG_LOSS_TIMEOUT)][15:0];
    o_cfg.loss_tick         = word[cfg_word(REG_LOSS_TICK)][15:0];
    o_cfg.sync_guard        = word[cfg_word(REG_SYNC_GUARD)][15:0];
    o_cfg.setup_timeout     = word[cfg_word(REG_SETUP_TIMEOUT)][15:0];
    o_cfg.rtt_interval      = word[cfg_word(REG_RTT_INTERVAL)][15:0];
    o_cfg.reo_quota         = word[cfg_word(REG_REO_QUOTA)][15:0];
    o_cfg.settle_wait       = word[cfg_word(REG_SETTLE_WAIT)][15:0];
    o_cfg.page_factor       = word[cfg_word(REG_PAGE_FACTOR)][8:0];
    o_cfg.peer_loss_tick    = word[cfg_word(REG_PEER_LOSS_TICK)][15:0];
    o_cfg.dev_share         = word[cfg_word(REG_DEV_SHARE)][0];

    for (int unsigned d = 0; d < MAX_DEVICES; d++) begin
      o_cfg.peer_enable[d] = word[cfg_word(REG_PEER_ENABLE)+d/32][d%32];
    end

    for (int unsigned group = 0; group < 3; group++) begin
      o_cfg.mesh_peer[group] = word[cfg_word(REG_MESH_PEER)][MESH_PEER_STRIDE*group+:DEV_W];
    end

    for (int unsigned c = 0; c < CLASSES; c++) begin
      o_cfg.alpha[c]         = word[cfg_word(REG_ALPHA)][ALPHA_W*c+:ALPHA_W];
      o_cfg.mc_page_limit[c] = word[cfg_word(REG_MC_PAGE_LIMIT)+c][PAGE_W:0];
      o_cfg.mc_desc_limit[c] = word[cfg_word(REG_MC_DESC_LIMIT)+c][DESC_W:0];
      o_cfg.quantum[c]       = word[cfg_word(REG_QUANTUM)+c][15:0];
    end

    for (int unsigned p = 0; p < EGR_PORTS; p++) begin
      o_cfg.port_rate[p]       = word[cfg_word(REG_PORT_RATE)+p][15:0];
      o_cfg.pause_threshold[p] = word[cfg_word(REG_PAUSE_THRESHOLD)+p][OCC_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_write_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write && o_hit) |-> !i_read)
  else $error("pk_regs_cfg: read and write in one cycle");

  a_fixed_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word[cfg_word(REG_ID)] == ID_VALUE) && (word[cfg_word(REG_BUILD)] == BUILD_VALUE))
  else $error("pk_regs_cfg: identity word changed");
`endif

endmodule
