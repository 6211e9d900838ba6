# =============================================================================
# tools.mk : commands of the team's simulator and synthesis
# =============================================================================

# event-driven simulator, four-state, exits 1 on $error or a failed assertion
SIM            := poppy sim --timescale 1ns/1ps
SIM_TOP        := --top
SIM_SEED       := --seed
SIM_DEFINE     := -D
SIM_PLUSARG    := +
SIM_RANDOM_INIT := --two-state=random:@SEED@ --two-state-module lul_top

# gate-level runs, cell models without timing
SIM_GATE       := -nospecify --threads 2

# synthesis lint, latches refused outside the clock gate
SYN_LINT       := gatesyn lint --rules chip --no-latches --blackbox lul_clock_gate
SYN_TOP        := --top

# every team tool the flow calls must be on PATH
TEAM_TOOLS := poppy gatesyn

.PHONY: tools-check
tools-check:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
