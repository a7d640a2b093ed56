// ============================================================================
// stl_secded_enc.v : SECDED encoder, Hamming with overall parity
// ============================================================================

module stl_secded_enc #(
    parameter DATA_W  = 103,
    parameter CHECK_W = 8
) (
    input  wire [DATA_W-1:0]         data,
    output wire [CHECK_W+DATA_W-1:0] code
);

    localparam HAM_W = CHECK_W - 1;

    // ------------------------------------------------------------------------
    // Code construction
    // ------------------------------------------------------------------------
    // Data bit i sits at the (i+1)-th Hamming position that is not a power
    // of two, counting from position 3.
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
    // Check bits
    // ------------------------------------------------------------------------
    wire [HAM_W-1:0] hamming;

    genvar bit_check;
    generate
        for (bit_check = 0; bit_check < HAM_W; bit_check = bit_check + 1) begin : g_check
            localparam [DATA_W-1:0] MASK = check_mask(bit_check);
            assign hamming[bit_check] = ^(data & MASK);
        end
    endgenerate

    assign code = {^{hamming, data}, hamming, data};

endmodule
