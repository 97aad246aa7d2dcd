# Tool commands behind the generic make targets

# simulation: Poppy through the test runner
RUN_TESTS = tools/run_tests.sh

# elaboration check: gatesyn refuses latches, loops, undriven and multiply driven nets
ELAB = TMPDIR=/tmp gatesyn lint --top $(TOP) --rules chip --no-latches -f $(RTL_LIST)
# lines of its report that count as findings, and the accepted ones with a reason each
ELAB_FINDING = ^(Error|Warning):
ELAB_WAIVERS = tools/elab_waivers.txt

TEAM_TOOLS = poppy gatesyn laypnr eqcheck

-include tools/synth.mk
-include tools/pnr.mk
-include tools/gate.mk
