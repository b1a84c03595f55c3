// =============================================================================
// pk_regs_apb.sv : APB4 slave in the APB clock domain
// =============================================================================

module pk_regs_apb
  import pk_pkg::*;
  import pk_regs_pkg::*;
#(
  parameter int unsigned SYNC_STAGES = 2,
  parameter int unsigned CORE_WAIT   = 16
) (
  input  logic                  i_pclk,
  input  logic                  i_presetn,
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [31:0]           i_pwdata,
  input  logic [3:0]            i_pstrb,
  output logic [31:0]           o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  // Access toward the core clock domain and its answer
  output logic                  o_req_valid,
  input  logic                  i_req_ready,
  output regs_req_t             o_req,
  input  logic                  i_rsp_valid,
  input  regs_rsp_t             i_rsp,

  // Up flags and their echoes, each from a flop of the other domain
  input  logic                  i_core_up,
  output logic                  o_core_seen,
  output logic                  o_apb_up,
  input  logic                  i_apb_seen
);

  localparam int unsigned WAIT_W = $clog2(CORE_WAIT + 1);

  typedef enum logic [1:0] {
    A_IDLE,
    A_CHECK,
    A_REQ,
    A_WAIT
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // Up flags
  // ---------------------------------------------------------------------------

  logic core_up_sync;
  logic apb_seen_sync;
  logic apb_up_r;
  logic core_seen_r;

  pk_sync #(
    .WIDTH (1),
    .STAGES(SYNC_STAGES)
  ) u_core_up_sync (
    .i_clk  (i_pclk),
    .i_rst_n(i_presetn),
    .i_d    (i_core_up),
    .o_q    (core_up_sync)
  );

  // Resets to one, so only a low echo really sent by the core lets the APB
  // side come up
  pk_sync #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b1)
  ) u_apb_seen_sync (
    .i_clk  (i_pclk),
    .i_rst_n(i_presetn),
    .i_d    (i_apb_seen),
    .o_q    (apb_seen_sync)
  );

  // The APB side comes up only once the core has seen it down, so the core
  // has dropped every access of the previous session first
  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      apb_up_r    <= 1'b0;
      core_seen_r <= 1'b0;
    end else begin
      apb_up_r    <= apb_up_r || !apb_seen_sync;
      core_seen_r <= core_up_sync;
    end
  end

  assign o_apb_up    = apb_up_r;
  assign o_core_seen = core_seen_r;

  // ---------------------------------------------------------------------------
  // Access state machine
  // ---------------------------------------------------------------------------

  apb_state_e        state_r;
  apb_state_e        state_nxt;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  regs_req_t         req_r;
  logic              setup;
  logic              done;
  logic              done_error;
  logic [31:0]       done_rdata;

  assign setup = i_psel && !i_penable;

  always_comb begin
    state_nxt  = state_r;
    wait_nxt   = wait_r;
    done       = 1'b0;
    done_error = 1'b0;
    done_rdata = '0;

    case (state_r)
      A_IDLE: begin
        wait_nxt = '0;
        if (setup) begin
          state_nxt = A_CHECK;
        end
      end

      // A core that looks down gets CORE_WAIT cycles to come up, so an access
      // just after the core reset ends still completes normally
      A_CHECK: begin
        if (apb_up_r) begin
          if (core_up_sync) begin
            state_nxt = A_REQ;
          end else if (wait_r == WAIT_W'(CORE_WAIT)) begin
            done       = 1'b1;
            done_error = 1'b1;
          end else begin
            wait_nxt = wait_r + 1'b1;
          end
        end
      end

      // The offer stands only while the core is seen up. A request that the
      // crossing has not taken goes back to CHECK when the core goes down.
      // Nothing of it has reached the core, so the retry cannot perform it
      // twice.
      A_REQ: begin
        if (!core_up_sync) begin
          state_nxt = A_CHECK;
          wait_nxt  = '0;
        end else if (i_req_ready) begin
          state_nxt = A_WAIT;
        end
      end

      A_WAIT: begin
        if (!core_up_sync) begin
          done       = 1'b1;
          done_error = 1'b1;
        end else if (i_rsp_valid) begin
          done       = 1'b1;
          done_error = i_rsp.error;
          done_rdata = i_rsp.rdata;
        end
      end

      default: begin
        state_nxt = A_IDLE;
      end
    endcase

    if (done) begin
      state_nxt = A_IDLE;
    end
  end

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      state_r   <= A_IDLE;
      wait_r    <= '0;
      o_pready  <= 1'b0;
      o_pslverr <= 1'b0;
      o_prdata  <= '0;
    end else begin
      state_r   <= state_nxt;
      wait_r    <= wait_nxt;
      o_pready  <= done;
      o_pslverr <= done && done_error;
      o_prdata  <= done ? done_rdata : '0;
    end
  end

  always_ff @(posedge i_pclk) begin
    if ((state_r == A_IDLE) && setup) begin
      req_r.write <= i_pwrite;
      req_r.addr  <= i_paddr;
      req_r.wdata <= i_pwrite ? i_pwdata : '0;
      req_r.strb  <= i_pwrite ? i_pstrb : '0;
    end
  end

  // Not offered in a cycle in which the core is seen down, because a request
  // taken then could reach a core that a short reset has already released
  assign o_req_valid = (state_r == A_REQ) && core_up_sync;
  assign o_req       = req_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) o_pready |-> (i_psel && i_penable))
  else $error("pk_regs_apb: ready outside an access phase");

  a_ready_pulse :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) o_pready |=> !o_pready)
  else $error("pk_regs_apb: ready held for two cycles");

  a_error_with_ready :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) o_pslverr |-> o_pready)
  else $error("pk_regs_apb: error without ready");

  a_request_stable :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    (o_req_valid && !i_req_ready) |=> $stable(o_req))
  else $error("pk_regs_apb: request changed while offered");

  a_no_request_when_down :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) o_req_valid |-> (apb_up_r && core_up_sync))
  else $error("pk_regs_apb: request offered while a side is seen down");
`endif

endmodule
