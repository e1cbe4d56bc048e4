# Compile options of the top-level testbench

# Every generated file compiles at the build's OPT_FAST. The test program is a
# class, so each of its methods is a C++ function of its own and no file of it
# needs a lower level than the design.
