# Constant tables to logic

# yosys-slang turns case tables such as the rsqrt seed table into ROMs, and
# the flow would refuse the 7,936-bit one as an oversized memory. We map ROMs
# to logic here so that the 4,096-bit limit keeps applying to RAM arrays only.
memory_collect
memory_map -rom-only
