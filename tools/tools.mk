# Commands of the team's synthesis, layout, simulation and equivalence tools, kept here so that
# the rest of the build names none of them.

# Elaboration lint: no latches, loops, undriven or multiply driven nets. A read that can pass
# the end of an array (SV-276) is only a warning to the lint, so its output is searched for it.
ELAB_CMD := bash -c 'out=$$(gatesyn lint --top $(TOP) --rules chip --no-latches "$$@" 2>&1); \
  status=$$?; printf "%s\n" "$$out"; [ $$status -eq 0 ] || exit $$status; \
  if grep -q "\[SV-276\]" <<< "$$out"; then echo "reads past the end of an array" >&2; exit 1; fi' elab
