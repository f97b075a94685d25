# ============================================================================
# tb_compile.mk  Compiler options for the testbench's own C++ files
# ============================================================================
# Every top-level test ends up in one coroutine of tb_top, a C++ function of
# tens of thousands of lines that takes gcc over 20 minutes at -Os and
# 90 seconds at -O0. The testbench's files are compiled at -O0.
Vtb_top_tb_top%.o: OPT_FAST = -O0
Vtb_top_tb_top%.o: OPT_SLOW = -O0

# The design is compiled at -O1, which took 20 % less CPU time than -Os
# for the design files of a64_l16_c1, with the same run time of frame_wrap.
OPT_FAST := -O1

# gcc takes a precompiled header only at the optimization level it was built
# with, so the testbench's files take the one of the -O0 files.
Vtb_top_tb_top%.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(filter Vtb_top_tb_top%,$(VK_OBJS_FAST)): $(VK_PCH_H).slow.gch
