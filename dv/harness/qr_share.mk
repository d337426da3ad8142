# Shares of the QR engine through jmd_top (dv/tb/tb_tests_qr_share.cpp):
# WEIGHT against one-vector blocks on both builds, and the QR ceiling beside
# 15 other contexts on the full build
TOP_TESTS += qr_weight qr_ceiling
TOP_TESTS_REDUCED += qr_weight
