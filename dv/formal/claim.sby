[tasks]
ctx2
cover

[options]
ctx2: mode prove
ctx2: depth 6
cover: mode cover
cover: depth 40
timeout 600

[engines]
ctx2: smtbmc yices
cover: smtbmc yices

[script]
# The unit takes its sizes from the package alone, so each task reads a copy
# of the package with the sizes of claim_sizes.sed and stops unless all seven
# lines changed
exec -expect-return 0 -- sed -f claim_sizes.sed jmd_pkg.sv > claim_pkg.sv
exec -expect-stdout ^7$ -- diff jmd_pkg.sv claim_pkg.sv | grep -c '^>'
read_slang -D SYNTHESIS -D JMD_REDUCED --top claim_props claim_pkg.sv jmd_sched_apri.sv claim_props.sv
prep -top claim_props

[files]
rtl/jmd_pkg.sv
rtl/jmd_sched_apri.sv
dv/formal/claim_sizes.sed
dv/formal/claim_props.sv
