// Engines at sorter sizes off the package, which elaboration must refuse.
module pra_engine_size_check;

  function automatic pra_pkg::pra_cfg_t sorter_sizes(int unsigned segments, int unsigned depth);
    pra_pkg::pra_cfg_t cfg;
    cfg = pra_pkg::FullCfg;
    cfg.max_segments = segments;
    cfg.bank_depth = depth;
    return cfg;
  endfunction

  pra_engine #(
      .Cfg(sorter_sizes(8, pra_pkg::BankDepth))
  ) u_few_segments ();

  pra_engine #(
      .Cfg(sorter_sizes(pra_pkg::MaxSegments, 32))
  ) u_short_banks ();

endmodule
