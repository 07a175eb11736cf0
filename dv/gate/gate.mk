GATE_TEST ?= main

.PHONY: gates

gates:
	bash dv/gate/run.sh $(GATE_TEST)
