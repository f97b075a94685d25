+incdir+rtl/include
+define+NKR_ASAP7_MACROS
-f rtl/common/common.f
dv/models/fakeram7_128x64.v
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_256x34.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/checkers/nkr_fifo_chk.sv
dv/unit/common/tb_ram_sp_check.sv
dv/unit/common/tb_ram_1r1w_check.sv
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_ram_macros.sv
