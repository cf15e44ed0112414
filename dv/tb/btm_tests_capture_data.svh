// capture sweep: a and b must place the tone at the same instant, and the trim must stay at zero
localparam real CaptureLimitNs = 0.5;
localparam real CaptureTrimLimitNs = 2.0;
// a record at r = 0 is made from pair samples up to 63 ticks (3.94 ms) either side of its instant,
// so it holds b alone once its instant lies that far after a was stuck. the extra 0.26 ms covers
// the words that pass before the run limit flags a
localparam real CaptureSpanS = 4.2e-3;
real capture_trim_ns;
