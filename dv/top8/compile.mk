# The test tasks are inlined into one coroutine, which takes over half an hour to compile
# with optimization while the simulation spends little time in it. It is built without
# optimization and without the precompiled header, which must match the flags.
Vtb_top8___024root__0.o: OPT_FAST = -O0
Vtb_top8___024root__0.o: VK_PCH_I_FAST = -include Vtb_top8__pch.h
