// Configuration of the synthesized lb_mfg, for the manufacturing testbench
package lb_mfg_cfg_pkg;
  import lb_pkg::*;

  // make synth builds lb_mfg with its default configuration, so that is what the model gets
  localparam lb_cfg_t CFG = '{
      mfg: 1'b1,
      post_enable: LB_CFG_DEFAULT.post_enable,
      chain_length: LB_CFG_DEFAULT.chain_length,
      x_source_chains: LB_CFG_DEFAULT.x_source_chains,
      stim_width: LB_CFG_DEFAULT.stim_width,
      stim_safe: LB_CFG_DEFAULT.stim_safe,
      idcode: LB_CFG_DEFAULT.idcode,
      post: LB_CFG_DEFAULT.post
  };

endpackage
