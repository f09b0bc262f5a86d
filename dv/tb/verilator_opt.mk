# Compiler settings for the top-level testbench's C++ build, read by Verilator's make

# Compile the one huge function that holds every inlined test task without optimization.
# At the default level the compiler spends most of the build on it, while it runs only once per
# test event. The design logic in the other files keeps the default level. The file can't use
# the precompiled header, which was built at the default level, so it reads the header itself.
Vtb_top___024root__0.o: OPT_FAST = -O0
Vtb_top___024root__0.o: VK_PCH_I_FAST = -include Vtb_top__pch.h
