# Equivalence of the refactored units with their RTL before the change, by synthesis and eqcheck

SPLIT_THREADS ?= 1
SPLIT_BUDGET_S ?= 1800

# Synthesize both sides and prove one netlist against the other side's reference.
# $(1) unit, $(2) reduced or full
define split_checker_run
SPLIT_BUILD=$(SPLIT_BUILD) SPLIT_THREADS=$(SPLIT_THREADS) SPLIT_BUDGET_S=$(SPLIT_BUDGET_S) tools/split_equiv.sh $(1) $(2)
endef
