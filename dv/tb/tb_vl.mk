# ============================================================================
# tb_vl.mk : C++ build of a verilated testbench
# ============================================================================

include $(VM_PREFIX).mk

# A testbench's initial processes are each one coroutine with every task
# inlined, and the main one of tb_top holds every test. The compiler takes
# over fifteen minutes on that one at -Os and about one at -O0, so these
# files are built unoptimized and without the precompiled header, which is
# only valid at the optimization level it was built with. The design keeps
# -Os.
TB_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '___eval_initial__TOP__Vtiming' \
                     $(VM_PREFIX)___024root__*.cpp 2> /dev/null))

$(TB_PROCESS_OBJS): OPT_FAST := -O0
$(TB_PROCESS_OBJS): VK_PCH_I_FAST :=
