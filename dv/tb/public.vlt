`verilator_config

// State the testbench loads directly, never driven by a hook in the RTL
public_flat_rw -module "lvr_tel_rail" -var "tel_energy"
