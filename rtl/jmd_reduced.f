+define+JMD_REDUCED
-f rtl/jmd_units.f
