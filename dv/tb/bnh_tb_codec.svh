// CODES OF THE BURST FORMAT
class bnh_codec;
  static bit [31:0] crc_table[256];
  static byte unsigned gf_exp[512];
  static byte unsigned gf_log[256];
  static byte unsigned gen_poly[4][33];  // g[0..2t] per mode, monic
  static bit built;

  static function void build();
    int x;
    if (built) return;
    for (int i = 0; i < 256; i++) begin
      bit [31:0] c;
      c = 32'(i);
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
      crc_table[i] = c;
    end

    // GF(2^8), polynomial 0x11D
    x = 1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = byte'(x);
      gf_log[x] = byte'(i);
      x = x << 1;
      if (x & 'h100) x = x ^ 'h11D;
    end
    for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i-255];
    gf_log[0] = 0;

    // Generators with roots alpha^0 .. alpha^(2t-1)
    for (int m = 1; m < 4; m++) begin
      int two_t;
      byte unsigned g[33];
      two_t = 2 * mode_t_int(m);
      foreach (g[i]) g[i] = 0;
      g[0] = 1;
      for (int r = 0; r < two_t; r++) begin
        byte unsigned root;
        root = gf_exp[r];
        for (int i = r + 1; i > 0; i--) g[i] = g[i-1] ^ gf_mul(g[i], root);
        g[0] = gf_mul(g[0], root);
      end
      for (int i = 0; i < 33; i++) gen_poly[m][i] = g[i];
    end
    built = 1;
  endfunction

  static function int mode_t_int(int mode);
    case (mode)
      1: return 3;
      2: return 8;
      3: return 16;
      default: return 0;
    endcase
  endfunction

  static function int mode_k_int(int mode);
    return 255 - 2 * mode_t_int(mode);
  endfunction

  static function byte unsigned gf_mul(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[int'(gf_log[a]) + int'(gf_log[b])];
  endfunction

  // CRC-32 (zlib), register kept complemented between calls
  static function bit [31:0] crc32_step(bit [31:0] state, byte unsigned b);
    return (state >> 8) ^ crc_table[(state ^ 32'(b)) & 32'hFF];
  endfunction

  static function bit [31:0] crc32_bytes(byte unsigned data[$]);
    bit [31:0] s;
    s = 32'hFFFFFFFF;
    foreach (data[i]) s = crc32_step(s, data[i]);
    return ~s;
  endfunction

  // CRC-16 0x1021, init 0xFFFF, bytes most significant bit first
  static function bit [15:0] crc16_fields(bit [103:0] f);
    bit [15:0] c;
    c = 16'hFFFF;
    for (int i = 0; i < 13; i++) begin
      bit [7:0] b;
      b = f[8*i+:8];
      for (int j = 7; j >= 0; j--) begin
        bit fb;
        fb = c[15] ^ b[j];
        c = {c[14:0], 1'b0};
        if (fb) c = c ^ 16'h1021;
      end
    end
    return c;
  endfunction

  // Extended Golay (24,12)
  static function bit [23:0] golay_enc(bit [11:0] m);
    bit [22:0] r;
    bit [23:0] c;
    r = {m, 11'b0};
    for (int i = 22; i >= 11; i--) if (r[i]) r[i-:12] = r[i-:12] ^ 12'hC75;
    c[23:12] = m;
    c[11:1]  = r[10:0];
    c[0]     = ^{m, r[10:0]};
    return c;
  endfunction

  // 32-byte header code block from 104 field bits
  static function bit [255:0] hdr_encode(bit [103:0] f);
    bit [119:0] info;
    bit [255:0] blk;
    info = {crc16_fields(f), f};
    blk  = '0;
    for (int w = 0; w < 10; w++) begin
      bit [23:0] c;
      c = golay_enc(info[12*w+:12]);
      for (int j = 0; j < 24; j++) blk[10*j+w] = c[j];
    end
    return blk;
  endfunction

  // Fields of an error-free code block; ok is clear when the block is not a codeword
  static function bit hdr_decode_clean(bit [255:0] blk, output bit [103:0] f);
    bit [119:0] info;
    for (int w = 0; w < 10; w++) begin
      bit [23:0] c;
      for (int j = 0; j < 24; j++) c[j] = blk[10*j+w];
      info[12*w+:12] = c[23:12];
    end
    f = info[103:0];
    return hdr_encode(info[103:0]) == blk && crc16_fields(info[103:0]) == info[119:104];
  endfunction

  // Bit errors of each Golay word between two code blocks, worst word returned
  static function int hdr_worst_word_errors(bit [255:0] sent, bit [255:0] seen);
    int worst;
    bit [255:0] diff;
    diff  = sent ^ seen;
    worst = 0;
    for (int w = 0; w < 10; w++) begin
      int n;
      n = 0;
      for (int j = 0; j < 24; j++) n += int'(diff[10*j+w]);
      if (n > worst) worst = n;
    end
    return worst;
  endfunction

  // Parity of one lane codeword, data slots 1..k highest degree first
  static function void rs_parity(int mode, byte unsigned data[], output byte unsigned par[]);
    int two_t;
    byte unsigned lfsr[32];
    two_t = 2 * mode_t_int(mode);
    foreach (lfsr[i]) lfsr[i] = 0;
    foreach (data[n]) begin
      byte unsigned fb;
      fb = data[n] ^ lfsr[two_t-1];
      for (int i = two_t - 1; i > 0; i--) lfsr[i] = lfsr[i-1] ^ gf_mul(fb, gen_poly[mode][i]);
      lfsr[0] = gf_mul(fb, gen_poly[mode][0]);
    end
    par = new[two_t];
    for (int i = 0; i < two_t; i++) par[i] = lfsr[two_t-1-i];
  endfunction
endclass
