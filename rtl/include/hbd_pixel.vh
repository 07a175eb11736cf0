// Per-beat bus from hbd_ingress to hbd_moments.

localparam integer ING_BEAT_W = 1;
