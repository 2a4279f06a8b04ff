# Axiomatic checker against labelled executions, every litmus outcome and a long random run
AXIOM_SOURCES := dv/model/sp_axiom.c dv/model/axiom_test.c
AXIOM_TEST := build/axiom/axiom_test

TESTS += axiom_selftest
TEST_PREREQS += $(AXIOM_TEST)
TEST_NEEDS_axiom_selftest := $(AXIOM_TEST)

$(AXIOM_TEST): $(AXIOM_SOURCES) dv/model/sp_axiom.h dv/axiom/tests.mk
	@mkdir -p $(@D)
	gcc -O2 -Wall -Wextra -Werror -o $@ $(AXIOM_SOURCES)

run-axiom_selftest: $(AXIOM_TEST)
	$(AXIOM_TEST) dv/tests/cases/axiom dv/tests/cases/litmus
