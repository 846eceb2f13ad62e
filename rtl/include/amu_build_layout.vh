// Layout build figures, for unit layout and equivalence runs only
// NUM_PHI must be a multiple of eight (column groups of the sums and the
// seed rules, two halves of the jet slots) with two towers a link. Twenty
// rows keep the calibration rings in a RAM macro, as in the shipped builds.
localparam integer NUM_PHI = 8;
localparam integer NUM_LINKS = 4;
localparam integer NUM_ROWS = 20;
localparam integer SLOT_CYCLES = 40;
localparam integer SLOT_CROSSINGS = 4;
localparam integer TOP_N = 6;
localparam integer EG_ETA_BINS = 5;
localparam integer OFM_PAYLOAD_WORDS = 4;
