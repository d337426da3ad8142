# Sizes of the a priori ownership proof: 2 contexts, 8 pages of 4 words, and
# beats of 4 bytes, applied to the reduced build's package
s/localparam int NUM_CTX = 4;/localparam int NUM_CTX = 2;/
s/localparam int LLR_DATA_W = 128;/localparam int LLR_DATA_W = 32;/
s/localparam int APR_PAGE_WORDS = 16;/localparam int APR_PAGE_WORDS = 4;/
s/localparam int APR_WORDS = NUM_CTX \* 128;/localparam int APR_WORDS = NUM_CTX * 16;/
s/localparam int APR_RSV_PAGES = 6;/localparam int APR_RSV_PAGES = 2;/
