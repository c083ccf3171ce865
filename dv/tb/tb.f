dv/tb/rpe_tb_pkg.sv
dv/tb/rpe_tb_rx_driver.sv
dv/tb/rpe_tb_tx_monitor.sv
dv/tb/rpe_tb_axil_master.sv
dv/tb/rpe_tb_coverage.sv
dv/tb/tb_top.sv
dv/tb/rpe_tb_exit.c
