# Compile options of the top-level testbench

# Compile the test program at -O0. Verilator inlines every task of the test
# program into one coroutine that no output split can break up, and gcc needs
# about ten times longer for it at -O1 than at -O0. The simulation spends its
# time in the design, not in that function. Only the test program makes a
# source file this large.
TB_PROGRAM_OBJS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 -name '$(VM_PREFIX)_*.cpp' ! -name '*__Slow*' -size +4M)))

$(TB_PROGRAM_OBJS): private override OPT_FAST = -O0
$(TB_PROGRAM_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
