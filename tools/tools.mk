# Commands of the team's synthesis, layout, simulation and equivalence tools, kept here so that
# the rest of the build names none of them.

# Elaboration lint: no latches, loops, undriven or multiply driven nets.
ELAB_CMD := gatesyn lint --top $(TOP) --rules chip --no-latches
