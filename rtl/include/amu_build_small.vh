// Small build figures
localparam integer NUM_PHI = 72;
localparam integer NUM_LINKS = 36;
localparam integer NUM_ROWS = 24;
localparam integer SLOT_CYCLES = 40;
localparam integer SLOT_CROSSINGS = 4;
localparam integer TOP_N = 6;
localparam integer EG_ETA_BINS = 6;
localparam integer OFM_PAYLOAD_WORDS = 4;
