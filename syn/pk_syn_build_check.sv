// =============================================================================
// pk_syn_build_check.sv : confirms the default build of unit synthesis
// =============================================================================

// Unit synthesis takes each unit's default BUILD, so the default must be the
// fabric build of the profile asked for, or the unit results would not mean
// what they say.
module pk_syn_build_check
  import pk_pkg::*;
();

`ifdef PK_UNIT_PROFILE_FULL
  localparam build_t EXPECTED = make_build(TOPO_FABRIC, PROFILE_FULL);
`else
  localparam build_t EXPECTED = make_build(TOPO_FABRIC, PROFILE_REDUCED);
`endif

  if (BUILD_DEFAULT != EXPECTED) begin : g_default_check
    $error("BUILD_DEFAULT is not the fabric build of the requested profile");
  end

endmodule
