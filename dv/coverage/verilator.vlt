`verilator_config
// nets that tests force through VPI, which Verilator honours only on forceable signals
forceable -module "ep_bc" -var "timing"
