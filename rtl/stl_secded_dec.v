// ============================================================================
// stl_secded_dec.v : SECDED decoder with single-bit correction
// ============================================================================

module stl_secded_dec #(
    parameter DATA_W  = 103,
    parameter CHECK_W = 8
) (
    input  wire [CHECK_W+DATA_W-1:0] code,
    output wire [DATA_W-1:0]         data,
    output wire [CHECK_W-1:0]        syndrome,
    output wire                      corrected,
    output wire                      uncorrectable
);

    localparam HAM_W  = CHECK_W - 1;
    localparam LAST_W = HAM_W + DATA_W;

    // ------------------------------------------------------------------------
    // Code construction, as in the encoder
    // ------------------------------------------------------------------------
    function integer data_position;
        input integer index;
        integer position;
        integer count;
        begin
            data_position = 0;
            count         = 0;
            for (position = 3; position < (1 << HAM_W); position = position + 1) begin
                if ((position & (position - 1)) != 0) begin
                    if (count == index) begin
                        data_position = position;
                    end
                    count = count + 1;
                end
            end
        end
    endfunction

    function [DATA_W-1:0] check_mask;
        input integer check;
        integer index;
        begin
            check_mask = {DATA_W{1'b0}};
            for (index = 0; index < DATA_W; index = index + 1) begin
                check_mask[index] = ((data_position(index) >> check) & 1) != 0;
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Syndrome
    // ------------------------------------------------------------------------
    wire [DATA_W-1:0] stored_data    = code[DATA_W-1:0];
    wire [HAM_W-1:0]  stored_hamming = code[DATA_W+HAM_W-1:DATA_W];
    wire [HAM_W-1:0]  error_position;
    wire              parity_error   = ^code;

    genvar bit_check;
    generate
        for (bit_check = 0; bit_check < HAM_W; bit_check = bit_check + 1) begin : g_check
            localparam [DATA_W-1:0] MASK = check_mask(bit_check);
            assign error_position[bit_check] = stored_hamming[bit_check] ^ ^(stored_data & MASK);
        end
    endgenerate

    assign syndrome = {parity_error, error_position};

    // ------------------------------------------------------------------------
    // Classification and correction
    // ------------------------------------------------------------------------
    // An odd error count that points past the last code position can only
    // come from three or more flips, so it is reported as uncorrectable.
    wire beyond = ({{(32-HAM_W){1'b0}}, error_position} > LAST_W);

    assign corrected     = parity_error && !beyond;
    assign uncorrectable = (!parity_error && (error_position != {HAM_W{1'b0}})) ||
                           (parity_error && beyond);

    genvar bit_index;
    generate
        for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_fix
            localparam integer POSITION = data_position(bit_index);
            assign data[bit_index] = stored_data[bit_index] ^
                                 (parity_error && ({{(32-HAM_W){1'b0}}, error_position} == POSITION));
        end
    endgenerate

endmodule
