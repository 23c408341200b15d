TESTS += code

code_TOP := tb_code
code_SEEDS := 1 2 3
code_ARGS := +cases=$(CURDIR)/dv/tests/cases
