+incdir+dv/tests
dv/model/oxl_dram_model.sv
dv/tb/oxl_tb_pkg.sv
dv/tb/oxl_ref_model.sv
dv/tb/oxl_tb_axi.sv
dv/tb/oxl_tb_apb.sv
dv/tb/oxl_tb_scoreboard.sv
dv/tb/oxl_tb_phy_mon.sv
dv/tb/oxl_tb.sv
