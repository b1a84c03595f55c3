// =============================================================================
// pk_syn_build_check.sv : confirms the default build is reduced fabric
// =============================================================================

// Unit synthesis takes each unit's default BUILD, so the default must stay
// the reduced fabric build for the unit results to mean what they say.
module pk_syn_build_check
  import pk_pkg::*;
();

  localparam build_t REDUCED_FABRIC = make_build(TOPO_FABRIC, PROFILE_REDUCED);

  if (BUILD_DEFAULT != REDUCED_FABRIC) begin : g_default_check
    $error("BUILD_DEFAULT is not the reduced fabric build");
  end

endmodule
