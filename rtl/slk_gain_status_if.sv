// Channel state for register reads
interface slk_gain_status_if;
  import slk_gain_pkg::*;

  // Tracker
  slk_gain_track_state_t [GAIN_CHANNELS-1:0]                        state;
  slk_gain_counts_t      [GAIN_CHANNELS-1:0]                        last;
  slk_gain_counts_t      [GAIN_CHANNELS-1:0]                        counts;
  logic                  [GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches;

  // Loop
  slk_gain_acc_t         [GAIN_CHANNELS-1:0]                        accumulator;
  logic                  [GAIN_CHANNELS-1:0]                        at_limit;

  modport tracker(output state, last, counts, batches);
  modport loop(output accumulator, at_limit);
  modport registers(input state, last, counts, batches, accumulator, at_limit);
endinterface
