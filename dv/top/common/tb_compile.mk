# ============================================================================
# tb_compile.mk  Compiler options for the testbench's own C++ files
# ============================================================================
# Every top-level test ends up in one coroutine of tb_top, a C++ function of
# tens of thousands of lines that takes gcc over 20 minutes at -Os and
# 90 seconds at -O0. The testbench's files are compiled at -O0 without the
# precompiled header, which is built at -Os, and the design keeps -Os.
Vtb_top_tb_top%.o: OPT_FAST = -O0
Vtb_top_tb_top%.o: OPT_SLOW = -O0
Vtb_top_tb_top%.o: VK_PCH_I_FAST = -include Vtb_top__pch.h
Vtb_top_tb_top%.o: VK_PCH_I_SLOW = -include Vtb_top__pch.h
