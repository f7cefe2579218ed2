[gold]
read_slang --top phk_switch_arb -f gold.f
prep -top phk_switch_arb

[gate]
read_slang --top phk_switch_arb -f gate.f
prep -top phk_switch_arb

[strategy sat]
use sat
depth 5
