// =============================================================================
// tb_tests_credit.svh : credit count and credit accounting tests
// =============================================================================

class tb_credit extends tb_loss;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      default: super.run_feature(name, found);
    endcase
  endtask

endclass
