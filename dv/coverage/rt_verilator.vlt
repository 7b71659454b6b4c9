`verilator_config
// the fail-safe trip test forces both encoders' fail-safe input through VPI
forceable -module "ep_mnch_enc" -var "failsafe_i"
