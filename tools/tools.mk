TOOL_COMMANDS = gatesyn poppy

MACRO_BOXES = $(foreach model,$(MACRO_MODELS),--ours $(model)) $(foreach macro,$(MACROS),--blackbox $(macro))

# STEPS
ELAB = gatesyn lint --rules chip --no-latches $(MACRO_BOXES)
SYNTH = gatesyn tools/synth.tcl
TEST_RUNNER = sh tools/run_tests.sh
