`verilator_config
// The upset campaign reads, deposits and flips the block's flops by
// hierarchical name through VPI: every variable of the block's modules is
// public; the bench's own code stays private (and optimized). A module
// missing here fails the campaign (its listed flops cannot be reached).
public_flat_rw -module "brake" -var "*"
public_flat_rw -module "brake_filter" -var "*"
public_flat_rw -module "brake_cmd_in" -var "*"
public_flat_rw -module "brake_seq" -var "*"
public_flat_rw -module "brake_readback" -var "*"
public_flat_rw -module "brake_tpulse" -var "*"
public_flat_rw -module "brake_heartbeat" -var "*"
public_flat_rw -module "brake_fault" -var "*"
public_flat_rw -module "brake_regs" -var "*"
public_flat_rw -module "cmn_sync" -var "*"
public_flat_rw -module "cmn_rst_sync" -var "*"
