
  // The library holds pra_stage at FullCfg. The fields that derive_cfg
  // changes are not read inside the stage, so every derived build shares it.
  if (Cfg != pra_pkg::derive_cfg(pra_pkg::FullCfg, Cfg.variant, Cfg.max_rx, Cfg.num_engines))
  begin : gen_cfg_check
    $error("pra_stage library was built for pra_pkg::FullCfg");
  end

