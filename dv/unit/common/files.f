+incdir+rtl/include
-f rtl/common/common.f
dv/checkers/nkr_fifo_chk.sv
dv/unit/common/tb_ram_sp_check.sv
dv/unit/common/tb_ram_1r1w_check.sv
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_common.sv
