# The test tasks are inlined into one coroutine, which takes over half an hour to compile
# with optimization while the simulation spends little time in it. It is built without
# optimization and without the precompiled header, which must match the flags. Which numbered
# file holds it depends on the tests, so the rule names the largest one.
COROUTINE := $(basename $(firstword $(shell ls -S Vtb_top8___024root__[0-9]*.cpp 2>/dev/null)))
$(COROUTINE).o: OPT_FAST = -O0
$(COROUTINE).o: VK_PCH_I_FAST = -include Vtb_top8__pch.h
