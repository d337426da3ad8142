# Sizes of the chain proofs: 2 contexts, 8 sample pages (4 of them shared)
# and 8 egress pages, applied to the reduced build's package
s/localparam int NUM_CTX = 4;/localparam int NUM_CTX = 2;/
s/localparam int SMP_WORDS = NUM_CTX \* 128;/localparam int SMP_WORDS = NUM_CTX * 64;/
s/localparam int SMP_RSV_PAGES = 4;/localparam int SMP_RSV_PAGES = 2;/
s/localparam int EGR_WORDS = 1024;/localparam int EGR_WORDS = 128;/
