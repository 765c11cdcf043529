# Tool commands of the team flow, included by the top Makefile

SIM_RUN    := tools/sim_test.sh
ELAB_RUN    = gatesyn lint --top lpps_top --rules chip --no-latches $(foreach macro,$(basename $(notdir $(file <rtl/lpps_macros.f))),--blackbox $(macro)) -f $(1)
SYNTH_RUN  := tools/synth.sh

TOOLS_USED := poppy gatesyn

tools-check:
	@for t in $(TOOLS_USED); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
