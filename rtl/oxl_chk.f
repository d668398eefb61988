rtl/chk/oxl_ram_1r1w_chk.sv
