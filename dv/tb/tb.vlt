`verilator_config
// Upsets and the memory preload reach these through VPI. The edge keeps the logic
// behind the copies out of the per-call input evaluation, which otherwise costs
// most of the run time, and Verilator then evaluates that logic only right after
// the falling edge. Write the copies between the rising and the falling edge.
public_flat_rw -module "tk_tmr_reg" -var "copy0_reg" @(negedge clk)
public_flat_rw -module "tk_tmr_reg" -var "copy1_reg" @(negedge clk)
public_flat_rw -module "tk_tmr_reg" -var "copy2_reg" @(negedge clk)
public_flat_rw -module "RM_IHPSG13_*" -var "mem"
// Flop arrays of the RAM and FIFO wrappers, for upsets by name pattern
public_flat_rw -module "tk_ram_1r1w" -var "mem"
public_flat_rw -module "tk_ram_sp" -var "mem"
public_flat_rw -module "tk_fifo" -var "mem"
public_flat_rw -module "tk_log_fifo" -var "mem"
// Plain registers of the review cases, reached only by patterns that name them
public_flat_rw -module "tk_neuron_bank" -var "data_reg" @(negedge clk)
public_flat_rw -module "tk_neuron_bank" -var "code_reg" @(negedge clk)
public_flat_rw -module "tk_evt_out" -var "slot_reg"
// Strobes that time those upsets
public_flat_rd -module "tk_neuron_bank" -var "scrub_load"
public_flat_rd -module "tk_weight_port" -var "capture"
