// Framer burst state back to timing recovery, one context per channel.
interface rdm_burst_fb_if #(
    parameter int unsigned NUM_CH = 48
);
  logic       epoch   [NUM_CH];  // toggles when the framer takes an APPLY marker
  logic [7:0] consumed[NUM_CH];  // symbols consumed since the restart, wrapping
  logic [7:0] history [NUM_CH];  // burst state after each, bit 0 the newest

  modport framer(output epoch, output consumed, output history);
  modport timing(input epoch, input consumed, input history);
endinterface
