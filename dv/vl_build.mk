# Generated files over 4 MB compile at -O0 and without the precompiled header,
# which is built at the other files' level. At -O1 or -Os gcc spends over ten
# minutes on the top-level testbench's initial block, which holds the test tasks.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJS): private override OPT_FAST := -O0
$(LARGE_OBJS): private VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
