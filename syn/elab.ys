# Elaboration checks, run after the design is read and its hierarchy built

proc

# No latches, combinational loops, undriven or multiply driven nets
flatten
check -assert -nolatches
