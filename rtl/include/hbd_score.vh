// Slot result stream from hbd_scorer to hbd_ensemble.

localparam integer SR_W = 1;
