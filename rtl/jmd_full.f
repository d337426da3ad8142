-f rtl/jmd_units.f
