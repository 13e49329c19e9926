# Added to Verilator's makefile of each testbench build

# The testbench top compiles without optimisation, with the precompiled header
# of the slow files. Its initial blocks hold most of a top testbench's C++,
# and at -O1 they alone took longer than the rest of the build.
$(VM_PREFIX)_$(GX_VL_TB)__%.o: private override OPT_FAST := $(OPT_SLOW)
$(VM_PREFIX)_$(GX_VL_TB)__%.o: private override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)

# A pattern rule without a recipe adds no prerequisite, so the objects are
# named, or they could compile while the slow header is still being written
$(filter $(VM_PREFIX)_$(GX_VL_TB)__%.o,$(VK_OBJS_FAST) $(VK_OBJS_SLOW)): $(VK_PCH_H).slow.gch
