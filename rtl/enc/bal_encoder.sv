// Systematic encoder

module bal_encoder
  import bal_pkg::*;
  import bal_encoder_pkg::*;
#(
    // Unused, because both builds share one encoder
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e BUILD = BUILD_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             scheduler_enc_job_valid,
    output logic                             scheduler_enc_job_ready,
    input  enc_job_t                         scheduler_enc_job,
    input  logic                             scheduler_enc_abort_valid,
    input  logic        [      JOB_BITS-1:0] scheduler_enc_abort_job,
    output logic                             enc_scheduler_result_valid,
    input  logic                             enc_scheduler_result_ready,
    output job_result_t                      enc_scheduler_result,
    output logic                             enc_code_rd_valid,
    output logic        [CODE_SLOT_BITS-1:0] enc_code_rd_slot,
    input  code_slot_t                       code_enc_rd_data,
    output logic                             enc_dma_rd_req_valid,
    input  logic                             enc_dma_rd_req_ready,
    output dma_req_t                         enc_dma_rd_req,
    input  logic                             dma_enc_rd_valid,
    output logic                             dma_enc_rd_ready,
    input  logic        [ AXI_DATA_BITS-1:0] dma_enc_rd_data,
    input  logic                             dma_enc_rd_last,
    input  logic                             dma_enc_rd_error,
    output logic                             enc_dma_wr_req_valid,
    input  logic                             enc_dma_wr_req_ready,
    output dma_req_t                         enc_dma_wr_req,
    output logic                             enc_dma_wr_valid,
    input  logic                             enc_dma_wr_ready,
    output logic        [ AXI_DATA_BITS-1:0] enc_dma_wr_data,
    output logic                             enc_dma_wr_last,
    input  logic                             dma_enc_wr_done,
    input  logic                             dma_enc_wr_error
);

  // Run the jobs through their stages
  logic                                                setup_code_valid;
  logic                                                const_valid;
  enc_chain_const_t                                    const_chain;
  enc_geometry_t                                       const_geometry;
  logic             [           ROWS-1:0][GF_BITS-1:0] const_row_scale;
  logic                                                const_singular;
  logic                                                unpack_start_valid;
  logic             [       Z16_BITS-1:0]              unpack_start_z16;
  logic             [   SYM_IDX_BITS-1:0]              unpack_start_user_symbols;
  logic             [ USER_WORD_BITS-1:0]              unpack_start_user_words;
  logic             [BEAT_INDEX_BITS-1:0]              unpack_start_beats;
  enc_columns_t                                        unpack_start_columns;
  logic                                                unpack_start_buffer;
  logic                                                unpack_drop;
  logic                                                unpack_hold;
  logic                                                unpack_beat_valid;
  logic                                                beat_ready;
  logic             [BEAT_INDEX_BITS-1:0]              beat_index;
  logic                                                input_done;
  logic                                                accum_clear_valid;
  logic                                                accum_clear_buffer;
  logic                                                end_done;
  logic                                                frame_start_valid;
  logic                                                frame_start_buffer;
  enc_chain_const_t                                    frame_start_const;
  logic             [       Z16_BITS-1:0]              frame_start_z16;
  logic             [ FRAME_BIT_BITS-1:0]              frame_start_info_bits;
  logic             [ FRAME_BIT_BITS-1:0]              frame_start_frame_bits;
  logic             [BEAT_INDEX_BITS-1:0]              frame_start_out_beats;
  logic                                                chain_release;
  logic                                                chain_read_buffer;
  logic                                                info_write_valid;
  logic                                                info_write_buffer;
  logic                                                output_request_sent;
  logic                                                out_active;
  logic                                                out_buffer;
  logic                                                out_info_done;
  logic             [BEAT_INDEX_BITS-1:0]              out_info_count;
  logic                                                issue_last;

  bal_encoder_control u_control (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .scheduler_enc_job_valid   (scheduler_enc_job_valid),
      .scheduler_enc_job_ready   (scheduler_enc_job_ready),
      .scheduler_enc_job         (scheduler_enc_job),
      .scheduler_enc_abort_valid (scheduler_enc_abort_valid),
      .scheduler_enc_abort_job   (scheduler_enc_abort_job),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_scheduler_result_ready(enc_scheduler_result_ready),
      .enc_scheduler_result      (enc_scheduler_result),
      .enc_code_rd_valid         (enc_code_rd_valid),
      .enc_code_rd_slot          (enc_code_rd_slot),
      .code_enc_rd_data          (code_enc_rd_data),
      .enc_dma_rd_req_valid      (enc_dma_rd_req_valid),
      .enc_dma_rd_req_ready      (enc_dma_rd_req_ready),
      .enc_dma_rd_req            (enc_dma_rd_req),
      .dma_enc_rd_valid          (dma_enc_rd_valid),
      .dma_enc_rd_ready          (dma_enc_rd_ready),
      .dma_enc_rd_last           (dma_enc_rd_last),
      .dma_enc_rd_error          (dma_enc_rd_error),
      .enc_dma_wr_req_valid      (enc_dma_wr_req_valid),
      .enc_dma_wr_req_ready      (enc_dma_wr_req_ready),
      .enc_dma_wr_req            (enc_dma_wr_req),
      .dma_enc_wr_done           (dma_enc_wr_done),
      .dma_enc_wr_error          (dma_enc_wr_error),
      .setup_code_valid          (setup_code_valid),
      .const_valid               (const_valid),
      .const_chain               (const_chain),
      .const_geometry            (const_geometry),
      .const_row_scale           (const_row_scale),
      .const_singular            (const_singular),
      .unpack_start_valid        (unpack_start_valid),
      .unpack_start_z16          (unpack_start_z16),
      .unpack_start_user_symbols (unpack_start_user_symbols),
      .unpack_start_user_words   (unpack_start_user_words),
      .unpack_start_beats        (unpack_start_beats),
      .unpack_start_columns      (unpack_start_columns),
      .unpack_start_buffer       (unpack_start_buffer),
      .unpack_drop               (unpack_drop),
      .unpack_hold               (unpack_hold),
      .unpack_beat_valid         (unpack_beat_valid),
      .beat_ready                (beat_ready),
      .beat_index                (beat_index),
      .input_done                (input_done),
      .accum_clear_valid         (accum_clear_valid),
      .accum_clear_buffer        (accum_clear_buffer),
      .end_done                  (end_done),
      .frame_start_valid         (frame_start_valid),
      .frame_start_buffer        (frame_start_buffer),
      .frame_start_const         (frame_start_const),
      .frame_start_z16           (frame_start_z16),
      .frame_start_info_bits     (frame_start_info_bits),
      .frame_start_frame_bits    (frame_start_frame_bits),
      .frame_start_out_beats     (frame_start_out_beats),
      .chain_release             (chain_release),
      .chain_read_buffer         (chain_read_buffer),
      .info_write_valid          (info_write_valid),
      .info_write_buffer         (info_write_buffer),
      .output_request_sent       (output_request_sent),
      .out_active                (out_active),
      .out_buffer                (out_buffer),
      .out_info_done             (out_info_done),
      .out_info_count            (out_info_count),
      .issue_last                (issue_last)
  );

  // Derive the job constants from the code slot
  bal_encoder_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (setup_code_valid),
      .in_code      (code_enc_rd_data),
      .out_valid    (const_valid),
      .out_const    (const_chain),
      .out_geometry (const_geometry),
      .out_row_scale(const_row_scale),
      .out_singular (const_singular)
  );

  // Receive and accumulate user data
  logic                                     beat_last;
  logic                                     group_valid;
  enc_word_t [GROUP_WORDS-1:0]              group_word;
  logic                                     group_buffer;
  logic                                     group_end;
  logic      [       ROWS-1:0][GF_BITS-1:0] group_row_scale;
  logic      [   Z16_BITS-1:0]              group_z16;

  bal_encoder_unpack u_unpack (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (unpack_start_valid),
      .start_z16         (unpack_start_z16),
      .start_user_symbols(unpack_start_user_symbols),
      .start_user_words  (unpack_start_user_words),
      .start_beats       (unpack_start_beats),
      .start_columns     (unpack_start_columns),
      .start_buffer      (unpack_start_buffer),
      .drop              (unpack_drop),
      .hold              (unpack_hold),
      .beat_valid        (unpack_beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (dma_enc_rd_data),
      .beat_last         (beat_last),
      .beat_index        (beat_index),
      .frame_done        (input_done),
      .group_valid       (group_valid),
      .group_word        (group_word),
      .group_buffer      (group_buffer),
      .group_end         (group_end),
      .group_row_scale   (group_row_scale),
      .group_z16         (group_z16)
  );

  // Accumulate the check sums
  logic                                                 update_valid;
  logic                                                 update_buffer;
  logic [BLOCK_BITS-1:0]                                chain_read_block;
  logic [      ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] chain_read_data;

  bal_encoder_accum u_accum (
      .clk            (clk),
      .rst_n          (rst_n),
      .group_valid    (group_valid),
      .group_word     (group_word),
      .group_buffer   (group_buffer),
      .group_end      (group_end),
      .group_row_scale(group_row_scale),
      .group_z16      (group_z16),
      .clear_valid    (accum_clear_valid),
      .clear_buffer   (accum_clear_buffer),
      .end_done       (end_done),
      .update_valid   (update_valid),
      .update_buffer  (update_buffer),
      .read_buffer    (chain_read_buffer),
      .read_block     (chain_read_block),
      .read_data      (chain_read_data)
  );

  // Solve the chain, write the frame
  logic                                    parity_ready;
  logic [PARITY_CHUNKS-1:0][WORD_BITS-1:0] parity;

  bal_encoder_chain u_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (frame_start_valid),
      .start_const  (frame_start_const),
      .start_z16    (frame_start_z16),
      .start_buffer (frame_start_buffer),
      .read_buffer  (chain_read_buffer),
      .read_block   (chain_read_block),
      .read_data    (chain_read_data),
      .release_valid(chain_release),
      .parity       (parity),
      .parity_ready (parity_ready)
  );

  bal_encoder_output u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .info_write_valid (info_write_valid),
      .info_write_buffer(info_write_buffer),
      .info_write_index (beat_index),
      .info_write_data  (dma_enc_rd_data),
      .start_valid      (frame_start_valid),
      .start_buffer     (frame_start_buffer),
      .start_info_bits  (frame_start_info_bits),
      .start_frame_bits (frame_start_frame_bits),
      .start_out_beats  (frame_start_out_beats),
      .request_sent     (output_request_sent),
      .parity           (parity),
      .parity_ready     (parity_ready),
      .active           (out_active),
      .buffer           (out_buffer),
      .info_done        (out_info_done),
      .info_read_count  (out_info_count),
      .issue_last       (issue_last),
      .out_valid        (enc_dma_wr_valid),
      .out_ready        (enc_dma_wr_ready),
      .out_data         (enc_dma_wr_data),
      .out_last         (enc_dma_wr_last)
  );

endmodule
