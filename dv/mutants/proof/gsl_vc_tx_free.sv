// VC transmit buffer with free outputs

// Every output comes from an undriven net, which the proof flow turns into a free input. The
// miter ties the outputs of the two copies together and checks that their inputs agree.
module gsl_vc_tx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    // Stream
    input  logic                      i_tvalid,
    output logic                      o_tready,
    input  logic [        DATA_W-1:0] i_tdata,
    input  logic [BYTES_PER_WORD-1:0] i_tkeep,
    input  logic                      i_tlast,
    input  logic                      i_tuser,

    // MAC
    output logic [ VC_COUNT_W-1:0] o_words,
    output logic                   o_has_end,
    input  logic                   i_grant,
    input  logic [FRAME_LEN_W-1:0] i_grant_len,
    input  logic                   i_cancel,
    input  logic                   i_release,

    // Arrival time of the oldest word not yet granted
    input  logic [TIMER_W-1:0] i_time,
    output logic [TIMER_W-1:0] o_age,

    // Fill stream
    input  logic      i_stream_read,
    output logic      o_stream_valid,
    output gsl_word_t o_stream_word,
    output logic      o_stream_end,
    output logic      o_stream_double,

    // Events
    output logic                o_packet,
    output logic                o_ecc_single,
    output logic                o_ecc_double,
    output logic [VC_PTR_W-1:0] o_ecc_address
);

  // Keep the free values on nets, because an undriven variable reads as a constant X
  wire                             free_tready;
  wire            [VC_COUNT_W-1:0] free_words;
  wire                             free_has_end;
  wire            [   TIMER_W-1:0] free_age;
  wire                             free_stream_valid;
  wire gsl_word_t                  free_stream_word;
  wire                             free_stream_end;
  wire                             free_stream_double;
  wire                             free_packet;
  wire                             free_ecc_single;
  wire                             free_ecc_double;
  wire            [  VC_PTR_W-1:0] free_ecc_address;

  assign o_tready        = free_tready;
  assign o_words         = free_words;
  assign o_has_end       = free_has_end;
  assign o_age           = free_age;
  assign o_stream_valid  = free_stream_valid;
  assign o_stream_word   = free_stream_word;
  assign o_stream_end    = free_stream_end;
  assign o_stream_double = free_stream_double;
  assign o_packet        = free_packet;
  assign o_ecc_single    = free_ecc_single;
  assign o_ecc_double    = free_ecc_double;
  assign o_ecc_address   = free_ecc_address;

endmodule
