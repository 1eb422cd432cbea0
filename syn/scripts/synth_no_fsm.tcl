# Registers kept out of FSM extraction

# Mark every register output so that no coarse pass extracts an FSM. The
# hierarchical flow runs its first coarse pass without SYNTH_ARGS, so -nofsm
# alone does not reach it, and FSM extraction stalls on the full block.
setattr -set fsm_encoding {"none"} {t:$*dff*} {%co:+[Q]} {w:*} %i
