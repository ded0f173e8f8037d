# Presence of the simulator and synthesis tools

.PHONY: check-tools
check-tools:
	@command -v poppy > /dev/null || { echo "missing tool: simulator (poppy)"; exit 1; }
	@command -v gatesyn > /dev/null || { echo "missing tool: synthesis (gatesyn)"; exit 1; }
