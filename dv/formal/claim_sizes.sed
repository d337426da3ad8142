# Sizes of the claim pointer proof: 2 contexts, 8 a priori pages of 4 words
# (64 beats), an 8-bit stored count and blocks of up to 255 vectors, applied
# to the reduced build's package
s/localparam int NUM_CTX = 4;/localparam int NUM_CTX = 2;/
s/localparam int BLK_LEN_W = 16;/localparam int BLK_LEN_W = 8;/
s/localparam int APR_PAGE_WORDS = 16;/localparam int APR_PAGE_WORDS = 4;/
s/localparam int APR_WORDS = NUM_CTX \* 128;/localparam int APR_WORDS = NUM_CTX * 16;/
s/localparam int APR_RSV_PAGES = 6;/localparam int APR_RSV_PAGES = 2;/
s/localparam int APR_CNT_W = 16;/localparam int APR_CNT_W = 8;/
s/localparam int APR_LLRS_W = 22;/localparam int APR_LLRS_W = 14;/
