# ============================================================================
# tb_vl.mk : C++ build of a verilated testbench
# ============================================================================

include $(VM_PREFIX).mk

# A testbench's initial processes are each one coroutine with every task
# inlined. The compiler takes minutes on the largest of them even at -O0,
# so files that are mostly such processes are built unoptimized. The other
# files keep -Os, because the scheduler's functions in them run on every
# evaluation. A precompiled header is only valid at the optimization level
# it was built with, so the unoptimized files take the one of the slow
# files, which is built unoptimized too. Without it each file of tb_top
# spends about half a minute on the model's headers.
TB_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell awk ' \
                     FNR == 1 { kind = "" } \
                     /^[A-Za-z][^;]* [{]$$/ { kind = /___eval_initial__TOP__Vtiming/ ? "process" : "other" } \
                     kind != "" { lines[FILENAME, kind]++; files[FILENAME] = 1 } \
                     END { for (f in files) if (lines[f, "process"] > lines[f, "other"]) print f }' \
                     $(VM_PREFIX)___024root__*.cpp 2> /dev/null))

$(TB_PROCESS_OBJS): OPT_FAST := -O0
$(TB_PROCESS_OBJS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TB_PROCESS_OBJS): $(VK_PCH_H).slow.gch
