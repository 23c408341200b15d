TESTS += code

code_TOP := tb_code
code_SEEDS := 1 2 3
code_ARGS := +cases=$(CURDIR)/dv/tests/cases

# The bench builds in about 120 s of CPU at -O0 and 520 s at the default -Os, while a seed runs
# in 6 s instead of 1 s, so it is built at -O0.
code_FLAGS := -CFLAGS -O0

TEST_FIRST += code
