# Shares of the QR engine through jmd_top (dv/tb/tb_tests_qr_share.cpp):
# WEIGHT against one-vector blocks on both builds, and the QR ceiling beside
# 15 other contexts on the full build
TOP_TESTS += qr_weight qr_ceiling
TOP_TESTS_REDUCED += qr_weight

# Slot shares of a weight-16 context that is eligible in bursts. The
# specification gives no bound for them, so this prints figures and runs
# outside `make test`.
.PHONY: measure-slot-gap
measure-slot-gap: $(BUILD)/tb_full/tb $(BUILD)/tb_reduced/tb FORCE
	$(call top_run,full,slot_gap,measure-slot-gap)
	$(call top_run,reduced,slot_gap,measure-slot-gap)
