// Large build figures
localparam integer NUM_PHI = 72;
localparam integer NUM_LINKS = 36;
localparam integer NUM_ROWS = 56;
localparam integer SLOT_CYCLES = 90;
localparam integer SLOT_CROSSINGS = 9;
localparam integer TOP_N = 12;
localparam integer EG_ETA_BINS = 14;
localparam integer OFM_PAYLOAD_WORDS = 7;
