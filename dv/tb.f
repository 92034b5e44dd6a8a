+incdir+../rtl/include
+incdir+tb
tb/ajg_tb_pkg.sv
tb/ajg_apb_driver.sv
tb/ajg_axi_slave.sv
tb/ajg_out_monitor.sv
tb/ajg_pair_monitor.sv
tb/ajg_axi_snoop.sv
tb/tb.sv
