// SECDED codes of the routing table words and of the EDAC payload words.
package wwk_secded_pkg;

  // SIZES
  localparam int unsigned DataW = wwk_pkg::TableDataW;
  localparam int unsigned CheckW = wwk_pkg::TableCheckW;
  localparam int unsigned HammingW = CheckW - 1;
  localparam int unsigned WordW = DataW + CheckW;
  localparam int unsigned LastPosition = DataW + HammingW;  // Hamming positions 1 to 24

  typedef logic [DataW-1:0] data_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [HammingW-1:0] syndrome_t;
  typedef syndrome_t [WordW-1:0] position_table_t;
  typedef data_t [HammingW-1:0] cover_table_t;

  // The word is {overall parity, Hamming bits, data}.
  localparam int unsigned HammingLsb = DataW;
  localparam int unsigned ParityBit = WordW - 1;

  typedef struct packed {
    word_t word;          // corrected code word
    data_t data;          // corrected data
    logic  single_error;
    logic  double_error;
  } decode_t;

  // CODE POSITIONS
  // Data bits fill the Hamming positions that are not powers of two, from position 3 up. The
  // overall parity bit has position 0, the position its single error leaves in the syndrome.
  function automatic position_table_t word_positions();
    position_table_t positions;
    int unsigned     position;

    position = 2;
    for (int unsigned index = 0; index < DataW; index++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[index] = syndrome_t'(position);
    end

    for (int unsigned index = 0; index < HammingW; index++) begin
      positions[HammingLsb+index] = syndrome_t'(1 << index);
    end
    positions[ParityBit] = '0;
    return positions;
  endfunction

  localparam position_table_t Position = word_positions();

  // Hamming bit b covers the data bits whose position has bit b set.
  function automatic cover_table_t cover_masks();
    cover_table_t masks;

    for (int unsigned check = 0; check < HammingW; check++) begin
      for (int unsigned index = 0; index < DataW; index++) begin
        masks[check][index] = Position[index][check];
      end
    end
    return masks;
  endfunction

  localparam cover_table_t Cover = cover_masks();

  // ENCODE
  function automatic word_t encode(data_t data);
    syndrome_t hamming;

    for (int unsigned check = 0; check < HammingW; check++) begin
      hamming[check] = ^(data & Cover[check]);
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  // DECODE
  // Syndrome trees, then a decode of the syndrome to one flip per word bit, so the read path
  // stays a few gates deep behind the RAM. A parity error whose syndrome points past the last
  // position is an odd multiple error and is reported as uncorrectable.
  function automatic decode_t decode(word_t word);
    syndrome_t syndrome;
    logic      parity_error;
    word_t     flip;
    decode_t   result;

    for (int unsigned check = 0; check < HammingW; check++) begin
      syndrome[check] = ^(word[DataW-1:0] & Cover[check]) ^ word[HammingLsb+check];
    end
    parity_error = ^word;

    for (int unsigned index = 0; index < WordW; index++) begin
      flip[index] = parity_error && syndrome == Position[index];
    end

    result.word         = word ^ flip;
    result.data         = result.word[DataW-1:0];
    result.single_error = parity_error && syndrome <= syndrome_t'(LastPosition);
    result.double_error = parity_error ? syndrome > syndrome_t'(LastPosition) : syndrome != '0;
    return result;
  endfunction

  // HSIAO CODE OF THE PAYLOAD WORDS
  // The check matrix comes from the generated table. The word is {check bits as stored, data}.
  localparam int unsigned HsiaoDataW = wwk_hsiao_pkg::HsiaoDataW;
  localparam int unsigned HsiaoCheckW = wwk_hsiao_pkg::HsiaoCheckW;
  localparam int unsigned HsiaoCodeW = HsiaoDataW + HsiaoCheckW;

  typedef logic [HsiaoDataW-1:0] hsiao_data_t;
  typedef logic [HsiaoCheckW-1:0] hsiao_check_t;
  typedef logic [HsiaoCodeW-1:0] hsiao_code_t;
  typedef hsiao_data_t [HsiaoCheckW-1:0] hsiao_row_table_t;
  typedef hsiao_check_t [HsiaoCodeW-1:0] hsiao_column_table_t;

  typedef struct packed {
    hsiao_code_t code;          // corrected codeword, check bits as stored
    hsiao_data_t data;          // corrected data, the stored bits on a double error
    logic        single_error;
    logic        double_error;
  } hsiao_decode_t;

  // Check bit r covers the data bits whose column has bit r set.
  function automatic hsiao_row_table_t hsiao_rows();
    hsiao_row_table_t rows;

    for (int unsigned row = 0; row < HsiaoCheckW; row++) begin
      for (int unsigned index = 0; index < HsiaoDataW; index++) begin
        rows[row][index] = wwk_hsiao_pkg::HsiaoColumn[index][row];
      end
    end
    return rows;
  endfunction

  localparam hsiao_row_table_t HsiaoRow = hsiao_rows();

  // Columns of the whole word: the data columns, then a unit vector per check bit
  function automatic hsiao_column_table_t hsiao_code_columns();
    hsiao_column_table_t columns;

    for (int unsigned index = 0; index < HsiaoDataW; index++) begin
      columns[index] = wwk_hsiao_pkg::HsiaoColumn[index];
    end
    for (int unsigned row = 0; row < HsiaoCheckW; row++) begin
      columns[HsiaoDataW+row] = hsiao_check_t'(1 << row);
    end
    return columns;
  endfunction

  localparam hsiao_column_table_t HsiaoCodeColumn = hsiao_code_columns();

  // ENCODE
  function automatic hsiao_code_t hsiao_encode(hsiao_data_t data);
    hsiao_check_t check;

    for (int unsigned row = 0; row < HsiaoCheckW; row++) begin
      check[row] = ^(data & HsiaoRow[row]);
    end
    return {check ^ wwk_hsiao_pkg::HsiaoInvert, data};
  endfunction

  localparam hsiao_code_t HsiaoZero = hsiao_encode('0);  // init word

  // DECODE
  // Syndrome trees, then one compare with its column per word bit. Only a syndrome equal to a
  // column is corrected. Every other non-zero syndrome is a double error, also the odd-weight
  // ones that a plain Hsiao decoder would take as single errors, such as that of a word of all
  // ones.
  function automatic hsiao_decode_t hsiao_decode(hsiao_code_t code);
    hsiao_check_t  syndrome;
    hsiao_code_t   flip;
    hsiao_decode_t result;

    for (int unsigned row = 0; row < HsiaoCheckW; row++) begin
      syndrome[row] = ^(code[HsiaoDataW-1:0] & HsiaoRow[row]) ^ code[HsiaoDataW+row]
          ^ wwk_hsiao_pkg::HsiaoInvert[row];
    end

    for (int unsigned index = 0; index < HsiaoCodeW; index++) begin
      flip[index] = syndrome == HsiaoCodeColumn[index];
    end

    result.code         = code ^ flip;
    result.data         = result.code[HsiaoDataW-1:0];
    result.single_error = |flip;
    result.double_error = syndrome != '0 && !(|flip);
    return result;
  endfunction

endpackage
