// AES-GCM for the model

// Forward cipher as FIPS 197 describes it
class mz_aes;
  static byte unsigned sbox[256];
  static bit ready = 1'b0;

  static function byte unsigned xtime(byte unsigned value);
    return byte'((value << 1) ^ ((value & 8'h80) != 0 ? 8'h1b : 8'h00));
  endfunction

  static function byte unsigned gmul(byte unsigned a, byte unsigned b);
    byte unsigned product = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[0]) product ^= a;
      a = xtime(a);
      b = b >> 1;
    end
    return product;
  endfunction

  // S-box from the inverse in GF(2^8) and the affine map
  static function void build();
    for (int value = 0; value < 256; value++) begin
      byte unsigned inverse = 0;
      byte unsigned result;
      if (value != 0) begin
        for (int candidate = 1; candidate < 256; candidate++) begin
          if (gmul(byte'(value), byte'(candidate)) == 1) inverse = byte'(candidate);
        end
      end
      result = inverse;
      for (int shift = 1; shift <= 4; shift++)
      result ^= byte'((inverse << shift) | (inverse >> (8 - shift)));
      sbox[value] = result ^ 8'h63;
    end
    ready = 1'b1;
  endfunction

  // Round keys as 4-byte words
  static function void expand(logic [255:0] key, bit wide, output logic [31:0] words[60],
                              output int rounds);
    int nk = wide ? 8 : 4;
    byte unsigned rcon = 8'h01;
    if (!ready) build();
    rounds = nk + 6;
    for (int i = 0; i < nk; i++) words[i] = wide ? key[255-32*i-:32] : key[127-32*i-:32];
    for (int i = nk; i < 4 * (rounds + 1); i++) begin
      logic [31:0] temp = words[i-1];
      if (i % nk == 0) begin
        temp = {temp[23:0], temp[31:24]};
        temp = {sbox[temp[31:24]], sbox[temp[23:16]], sbox[temp[15:8]], sbox[temp[7:0]]};
        temp[31:24] ^= rcon;
        rcon = xtime(rcon);
      end else if (nk > 6 && i % nk == 4) begin
        temp = {sbox[temp[31:24]], sbox[temp[23:16]], sbox[temp[15:8]], sbox[temp[7:0]]};
      end
      words[i] = words[i-nk] ^ temp;
    end
  endfunction

  static function logic [127:0] encrypt(logic [31:0] words[60], int rounds, logic [127:0] block);
    byte unsigned state[16];
    byte unsigned next [16];
    for (int i = 0; i < 16; i++) state[i] = block[127-8*i-:8];
    for (int round = 0; round <= rounds; round++) begin
      if (round > 0) begin
        // SubBytes and ShiftRows
        for (int column = 0; column < 4; column++)
        for (int row = 0; row < 4; row++) next[4*column+row] = sbox[state[4*((column+row)%4)+row]];
        // MixColumns
        if (round < rounds) begin
          for (int column = 0; column < 4; column++) begin
            byte unsigned a0 = next[4*column];
            byte unsigned a1 = next[4*column+1];
            byte unsigned a2 = next[4*column+2];
            byte unsigned a3 = next[4*column+3];
            next[4*column]   = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
            next[4*column+1] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
            next[4*column+2] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
            next[4*column+3] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
          end
        end
        state = next;
      end
      // AddRoundKey
      for (int column = 0; column < 4; column++) begin
        logic [31:0] word = words[4*round+column];
        for (int row = 0; row < 4; row++) state[4*column+row] ^= word[31-8*row-:8];
      end
    end
    for (int i = 0; i < 16; i++) block[127-8*i-:8] = state[i];
    return block;
  endfunction
endclass

// GF(2^128) product of NIST SP 800-38D
function automatic logic [127:0] mz_gf_mult(logic [127:0] x, logic [127:0] y);
  logic [127:0] z = '0;
  logic [127:0] v = y;
  for (int i = 127; i >= 0; i--) begin
    if (x[i]) z ^= v;
    v = v[0] ? ((v >> 1) ^ {8'he1, 120'h0}) : (v >> 1);
  end
  return z;
endfunction

// One TLS 1.3 application record: header, ciphertext of the text and type 0x17, tag
function automatic mz_bytes_t mz_tls_record(mz_pkg::mode_e mode, logic [255:0] key, logic [95:0] iv,
                                            longint unsigned rec_seq, mz_bytes_t text);
  logic [31:0] words[60];
  int rounds;
  logic [127:0] hash_key;
  logic [127:0] counter;
  logic [127:0] mask;
  logic [127:0] ghash = '0;
  logic [127:0] block;
  logic [95:0] nonce = iv ^ {32'h0, rec_seq};
  mz_bytes_t plain = text;
  mz_bytes_t record;
  int length;
  plain.push_back(8'h17);
  length = plain.size() + 16;
  mz_aes::expand(key, mode == mz_pkg::MODE_AES256, words, rounds);
  hash_key = mz_aes::encrypt(words, rounds, 128'h0);
  record = {8'h17, 8'h03, 8'h03, 8'(length >> 8), 8'(length)};

  // Additional data is the record header
  block = '0;
  for (int i = 0; i < 5; i++) block[127-8*i-:8] = record[i];
  ghash = mz_gf_mult(ghash ^ block, hash_key);

  // Counter mode from J0 + 1
  for (int position = 0; position < plain.size(); position += 16) begin
    counter = {nonce, 32'(position / 16 + 2)};
    mask = mz_aes::encrypt(words, rounds, counter);
    block = '0;
    for (int i = 0; i < 16 && position + i < plain.size(); i++) begin
      byte unsigned cipher_byte = plain[position+i] ^ mask[127-8*i-:8];
      record.push_back(cipher_byte);
      block[127-8*i-:8] = cipher_byte;
    end
    ghash = mz_gf_mult(ghash ^ block, hash_key);
  end
  block = {64'(5 * 8), 64'(plain.size() * 8)};
  ghash = mz_gf_mult(ghash ^ block, hash_key);
  mask  = mz_aes::encrypt(words, rounds, {nonce, 32'd1});
  ghash ^= mask;
  for (int i = 0; i < 16; i++) record.push_back(ghash[127-8*i-:8]);
  return record;
endfunction
