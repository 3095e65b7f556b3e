// Input flow control between the input and the output FIFO
interface slk_filter_credit_if;

  // Input: a first beat taken and held, a held first beat discarded by framing
  logic hold;
  logic release_held;

  // Output: registered TREADY of the slave port
  logic tready;

  modport input_unit(output hold, release_held, input tready);
  modport output_unit(input hold, release_held, output tready);
endinterface
