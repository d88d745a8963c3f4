// Stops the elaboration when a unit placed by a top netlist runs at another Cfg than in the full build.
module pra_gls_cfg_check #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter pra_pkg::pra_cfg_t Expected = pra_pkg::FullCfg
) ();

  if (Cfg != Expected) begin : g_config
    $fatal(1, "pra_gls_cfg_check: the unit runs at another Cfg than in the full build");
  end

endmodule
