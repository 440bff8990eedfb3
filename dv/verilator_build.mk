# C++ build settings for the Verilator testbenches, read after the generated makefile

OPT_FAST = -O1
OPT_GLOBAL = -O1

# The slow-path files run once, at start-up. With coverage they hold a
# registration call for every point, and two of them took gcc over 10 CPU
# minutes each at -O1.
OPT_SLOW = -O0

# Build the file of the testbench's initial process without optimisation. It is one coroutine that
# holds every test task inlined, which gcc takes far longer to optimise than the rest of the bench,
# and it runs only a few statements per cycle. The precompiled header is built with other options,
# so this file reads the plain header instead. The process lies in the root class, or in a class of
# the testbench module of its own when a forked task keeps a dynamic scope.
initial_objects := $(patsubst %.cpp,%.o,$(shell grep -l -E 'eval_initial__TOP__(tb__)?Vtiming__0__1.$(VM_PREFIX)(___024root|_tb). vlSelf. \{' $(VM_PREFIX)___024root__*.cpp $(VM_PREFIX)_tb__*.cpp 2>/dev/null))
$(initial_objects): private OPT_FAST = -O0
$(initial_objects): private VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
