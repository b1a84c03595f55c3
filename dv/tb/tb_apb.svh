// =============================================================================
// tb_apb.svh : APB4 master
// =============================================================================

class apb_master;
  virtual tb_apb_if vif;
  int               idx;
  tb_rng            rng;
  // A table access may wait for the table clear after reset, which takes
  // up to 32,768 core cycles in the full profile
  int               timeout = (TB_PROFILE == pk_pkg::PROFILE_FULL) ? 20000 : 4000;
  longint           st_accesses;

  function new(virtual tb_apb_if apb_if, int dev);
    vif = apb_if;
    idx = dev;
    rng = new(RS_TEST + 4 + dev);
    st_accesses = 0;
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
  endfunction

  // Starts the setup phase in the current cycle, so the caller must be just
  // after a falling pclk edge. completed is low when an APB reset cut the
  // access short.
  task automatic access_now(bit write, int addr, int wdata, int strb, output int rdata, output bit slverr,
                            output bit completed);
    int waited;
    rdata = 0;
    slverr = 0;
    completed = 0;
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = 16'(addr);
    vif.pwdata = write ? wdata : 32'(rng.u32());
    vif.pstrb = write ? 4'(strb) : 4'b0000;
    vif.pprot = 3'(rng.range(0, 7));
    @(posedge vif.pclk);
    if (!vif.presetn) begin
      @(negedge vif.pclk);
      idle();
      return;
    end
    @(negedge vif.pclk);
    vif.penable = 1;
    waited = 0;
    forever begin
      @(posedge vif.pclk);
      if (!vif.presetn) begin
        @(negedge vif.pclk);
        idle();
        return;
      end
      if (vif.pready) break;
      waited++;
      if (waited > timeout) begin
        tb_log::error($sformatf("device %0d: APB access to %04h never completed", idx, addr));
        @(negedge vif.pclk);
        idle();
        return;
      end
    end
    rdata = int'(vif.prdata);
    slverr = vif.pslverr;
    completed = 1;
    st_accesses++;
    @(negedge vif.pclk);
    idle();
  endtask

  task automatic access(bit write, int addr, int wdata, int strb, output int rdata, output bit slverr,
                        output bit completed);
    @(negedge vif.pclk);
    access_now(write, addr, wdata, strb, rdata, slverr, completed);
  endtask
endclass
