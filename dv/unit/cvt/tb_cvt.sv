// Random pixel testbench for the converter
module tb_cvt #(
    parameter int UNPREMULT = 1
);

  localparam int LATENCY = 8;  // trd_pix_valid to cvt_pix_valid
  localparam int GAP = LATENCY + 4;  // idle cycles around a settings change
  localparam int FORMATS = 5;
  localparam int MODES = 4;
  localparam int ROUNDS = 2;  // visits of every format and matrix pair
  localparam int REPORT_LIMIT = 10;
  localparam int NEUTRAL = 512;  // chroma of the RGB formats, which the model ignores
  localparam int ELEMENTS = 4;  // chroma elements behind one pixel
  localparam int UNPREMULT_LATENCY = 3;  // stages 2 to 5
  localparam int CODE_MAX = 1023;
  localparam int ALPHA_MAX = 255;

  localparam int FMT_RGB565 = 0;
  localparam int FMT_ARGB8888 = 1;
  localparam int FMT_ARGB2101010 = 2;
  localparam int FMT_NV12 = 3;
  localparam int FMT_P010 = 4;

  import "DPI-C" function int ajg_model_convert(
    int fmt,
    int csc_mode,
    int element,
    int cb,
    int cr
  );

  // DUT PORTS
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic [  2:0] cfg_fmt = '0;
  logic [  1:0] cfg_csc_mode = '0;
  logic         cfg_premult = 1'b0;
  logic         trd_pix_valid = 1'b0;
  logic         trd_pix_empty = 1'b0;
  logic [ 31:0] trd_pix_word0 = '0;
  logic [ 31:0] trd_pix_word1 = '0;
  logic [127:0] trd_pix_chroma0 = '0;
  logic [127:0] trd_pix_chroma1 = '0;
  logic         cvt_pix_valid;
  logic         cvt_pix_empty;
  logic [ 29:0] cvt_pix0;
  logic [ 29:0] cvt_pix1;
  logic [  9:0] cvt_pix_alpha0;
  logic [  9:0] cvt_pix_alpha1;

  always #5 clk = ~clk;

  ajg_cvt #(
      .UNPREMULT(UNPREMULT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_csc_mode   (cfg_csc_mode),
      .cfg_premult    (cfg_premult),
      .trd_pix_valid  (trd_pix_valid),
      .trd_pix_empty  (trd_pix_empty),
      .trd_pix_word0  (trd_pix_word0),
      .trd_pix_word1  (trd_pix_word1),
      .trd_pix_chroma0(trd_pix_chroma0),
      .trd_pix_chroma1(trd_pix_chroma1),
      .cvt_pix_valid  (cvt_pix_valid),
      .cvt_pix_empty  (cvt_pix_empty),
      .cvt_pix0       (cvt_pix0),
      .cvt_pix1       (cvt_pix1),
      .cvt_pix_alpha0 (cvt_pix_alpha0),
      .cvt_pix_alpha1 (cvt_pix_alpha1)
  );

  // The un-premultiply of one pixel alone, for the sweep of every component
  // and alpha, most of which no stored format can carry.
  logic [29:0] sweep_rgb = '0;
  logic [ 9:0] sweep_alpha = '0;
  logic [29:0] sweep_out;

  ajg_cvt_unpremult u_sweep (
      .clk         (clk),
      .cvt_premult (1'b1),
      .cvt_rgb_s2  (sweep_rgb),
      .cvt_alpha_s2(sweep_alpha),
      .cvt_rgb_s5  (sweep_out)
  );

  // RANDOM NUMBERS
  // A private xorshift generator gives the same traffic in every simulator.
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  function automatic bit yuv(int fmt);
    return fmt == FMT_NV12 || fmt == FMT_P010;
  endfunction

  // ALPHA AND UN-PREMULTIPLY, from the interface specification (Conversion)
  // The 10-bit alpha repeats the stored bits, and the 8-bit one indexes the
  // division. Formats without alpha are opaque.
  function automatic int alpha10(int fmt, bit [31:0] word);
    case (fmt)
      FMT_ARGB8888: return int'(word[31:24]) * 4 + int'(word[31:30]);
      FMT_ARGB2101010: return int'(word[31:30]) * 341;
      default: return CODE_MAX;
    endcase
  endfunction

  function automatic int alpha8(int fmt, bit [31:0] word);
    case (fmt)
      FMT_ARGB8888: return int'(word[31:24]);
      FMT_ARGB2101010: return int'(word[31:30]) * 85;
      default: return ALPHA_MAX;
    endcase
  endfunction

  // c * 255 / a rounded to nearest, halves up, limited to 1023
  function automatic int unpremult(int c, int a);
    int q;
    if (a == 0) return 0;
    q = (2 * c * ALPHA_MAX + a) / (2 * a);
    return (q > CODE_MAX) ? CODE_MAX : q;
  endfunction

  function automatic bit [29:0] unpremult_pixel(bit [29:0] pixel, int a);
    bit [29:0] straight;
    for (int c = 0; c < 3; c++) straight[c*10+:10] = 10'(unpremult(int'(pixel[c*10+:10]), a));
    return straight;
  endfunction

  // SCOREBOARD STATE
  typedef struct {
    bit        valid;
    bit        empty;
    bit [31:0] word[2];
    bit [127:0] chroma[2];
    int        cb[2];
    int        cr[2];
    bit [29:0] pixel[2];
    int        alpha[2];
    int        fmt;
    int        mode;
    bit        premult;
    longint    cycle;  // edge at which the DUT took the input
  } pair_t;

  pair_t pipe[$];  // one entry per edge, oldest first
  longint cycle = 0;
  int failures = 0;
  int checked[FORMATS][MODES];
  int pixels = 0;
  int empty_pairs = 0;
  int dropped = 0;  // pairs in flight when a reset came
  int count_reset = 0;
  int segments = 0;
  int chroma_zero[FORMATS];  // pixels whose chroma elements are all zero
  int chroma_ones[FORMATS];  // pixels whose chroma elements are all ones
  int luma_zero[FORMATS];
  int luma_ones[FORMATS];
  int premult_checked[FORMATS];  // pixels checked in premultiplied mode
  int premult_ignored[FORMATS];  // pixels checked with cfg_premult set and no un-premultiply
  bit alpha_seen[FORMATS][256];  // stored alpha values checked, by format
  int sweep_checked = 0;  // components checked by the sweep
  int sweep_failures = 0;
  int alpha_step = 0;  // next ARGB8888 alpha of the walk

  // KNOBS
  bit traffic = 1'b0;
  bit sweeping = 1'b0;
  int segment_fmt = FMT_RGB565;
  int unsigned p_valid = 100;
  int unsigned p_empty = 5;

  function automatic string fmt_name(int fmt);
    case (fmt)
      FMT_RGB565: return "RGB565";
      FMT_ARGB8888: return "ARGB8888";
      FMT_ARGB2101010: return "ARGB2101010";
      FMT_NV12: return "NV12";
      FMT_P010: return "P010";
      default: return $sformatf("FMT %0d", fmt);
    endcase
  endfunction

  function automatic string premult_label(bit premult);
    if (!premult) return "";
    return (UNPREMULT != 0) ? " premultiplied" : " with cfg_premult ignored";
  endfunction

  task automatic fail(input string text);
    failures++;
    if (failures <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, text);
  endtask

  // STIMULUS
  // Stored words carry the element in their low bits. NV12 luma sits in
  // bits 7:0 and P010 luma in bits 15:6, with random bits 5:0 below it. One
  // word in eight is all zeros or all ones over the element.
  function automatic bit [31:0] random_word(int fmt, bit checked);
    bit [31:0] word;
    case (fmt)
      FMT_RGB565, FMT_P010: word = {16'h0, 16'(rnd())};
      FMT_NV12: word = {24'h0, 8'(rnd())};
      default: word = rnd();
    endcase
    // ARGB8888 alpha walks through every value in turn, on words that reach
    // the check, or takes an extreme.
    if (fmt == FMT_ARGB8888)
      case (pick(0, 9))
        0, 1, 2, 3: begin
          word[31:24] = 8'(alpha_step);
          if (checked) alpha_step = (alpha_step + 1) % 256;
        end
        4: word[31:24] = chance(50) ? 8'h00 : 8'hff;
        5: word[31:24] = 8'(pick(1, 3));
        default: ;
      endcase
    if (yuv(fmt) && chance(12)) word = chance(50) ? 32'h0 : (fmt == FMT_NV12) ? 32'hff : 32'hffff;
    return word;
  endfunction

  // One chroma component of an element as stored: NV12 8 bits, P010 16 bits
  // with the value in 15:6.
  function automatic bit [15:0] random_component(int fmt, int style);
    bit [15:0] value;
    case (style)
      1: value = 16'h0;
      2: value = 16'hffff;
      default: value = 16'(rnd());
    endcase
    return (fmt == FMT_NV12) ? {8'h0, value[7:0]} : value;
  endfunction

  // The four chroma elements of a pixel in the chroma plane's layout (NV12
  // Cb in 7:0 and Cr in 15:8, P010 Cb in 15:0 and Cr in 31:16), C(i0, jn)
  // first. A pixel takes random elements, all zeros, all ones, or a mix of
  // the three per component. The RGB formats have no chroma plane and get
  // noise, which the converter must ignore.
  function automatic bit [127:0] chroma_words(int fmt);
    bit [127:0] words;
    int pixel_style;
    int style;
    if (!yuv(fmt)) return {rnd(), rnd(), rnd(), rnd()};
    pixel_style = pick(0, 9);
    for (int e = 0; e < ELEMENTS; e++) begin
      for (int half = 0; half < 2; half++) begin
        bit [15:0] component;
        case (pixel_style)
          0: style = 1;
          1: style = 2;
          2, 3: style = pick(0, 2);
          default: style = 0;
        endcase
        component = random_component(fmt, style);
        if (fmt == FMT_NV12) words[e*32+half*8+:8] = component[7:0];
        else words[e*32+half*16+:16] = component;
      end
      if (fmt == FMT_NV12) words[e*32+16+:16] = 16'h0;
    end
    return words;
  endfunction

  // 4:2:0 upsampling from the interface specification (Conversion): every
  // sample widened to 10 bits, then weights 3, 1, 3, 1 on C(i0, jn),
  // C(i0, jf), C(i1, jn), C(i1, jf), with rounding.
  function automatic void upsample(int fmt, bit [127:0] words, output int cb, output int cr);
    int sample_cb[ELEMENTS];
    int sample_cr[ELEMENTS];
    for (int e = 0; e < ELEMENTS; e++) begin
      bit [31:0] element;
      element = words[e*32+:32];
      if (fmt == FMT_NV12) begin
        sample_cb[e] = int'(element[7:0]) * 4;
        sample_cr[e] = int'(element[15:8]) * 4;
      end else begin
        sample_cb[e] = int'(element[15:6]);
        sample_cr[e] = int'(element[31:22]);
      end
    end
    cb = (3 * sample_cb[0] + sample_cb[1] + 3 * sample_cb[2] + sample_cb[3] + 4) / 8;
    cr = (3 * sample_cr[0] + sample_cr[1] + 3 * sample_cr[2] + sample_cr[3] + 4) / 8;
  endfunction

  // Counts the extreme pixels that reach the check.
  function automatic void count_extremes(int fmt, bit [31:0] word, bit [127:0] words);
    bit all_zero;
    bit all_ones;
    all_zero = 1'b1;
    all_ones = 1'b1;
    for (int e = 0; e < ELEMENTS; e++) begin
      bit [31:0] element;
      element = words[e*32+:32];
      if (fmt == FMT_NV12) begin
        all_zero &= element[15:0] == 16'h0;
        all_ones &= element[15:0] == 16'hffff;
      end else begin
        all_zero &= element == 32'h0;
        all_ones &= element == 32'hffff_ffff;
      end
    end
    if (all_zero) chroma_zero[fmt]++;
    if (all_ones) chroma_ones[fmt]++;
    if (word == 32'h0) luma_zero[fmt]++;
    if (word == ((fmt == FMT_NV12) ? 32'hff : 32'hffff)) luma_ones[fmt]++;
  endfunction

  task automatic drive();
    bit valid;
    bit empty;
    valid = traffic && chance(p_valid);
    empty = valid && chance(p_empty);
    trd_pix_valid <= valid;
    trd_pix_empty <= empty;
    trd_pix_word0 <= random_word(segment_fmt, valid && !empty);
    trd_pix_word1 <= random_word(segment_fmt, valid && !empty);
    trd_pix_chroma0 <= chroma_words(segment_fmt);
    trd_pix_chroma1 <= chroma_words(segment_fmt);
  endtask

  // CHECK OF ONE EDGE
  task automatic check(input pair_t due);
    logic [29:0] seen[2];
    logic [ 9:0] seen_alpha[2];
    seen[0] = cvt_pix0;
    seen[1] = cvt_pix1;
    seen_alpha[0] = cvt_pix_alpha0;
    seen_alpha[1] = cvt_pix_alpha1;

    if (!due.valid) begin
      if (cvt_pix_valid !== 1'b0)
        fail($sformatf("cvt_pix_valid %b with no pair taken %0d cycles before", cvt_pix_valid, LATENCY));
      return;
    end
    if (cvt_pix_valid !== 1'b1) begin
      fail($sformatf("pair taken in cycle %0d: cvt_pix_valid %b %0d cycles later", due.cycle, cvt_pix_valid, LATENCY));
      return;
    end
    if (cvt_pix_empty !== due.empty)
      fail($sformatf("pair taken in cycle %0d: cvt_pix_empty %b, trd_pix_empty was %b", due.cycle, cvt_pix_empty,
                     due.empty));
    if (due.empty) begin
      empty_pairs++;
      return;
    end
    for (int i = 0; i < 2; i++) begin
      if (seen[i] !== due.pixel[i]) begin
        if (yuv(due.fmt))
          fail($sformatf(
               "%s CSC_MODE %0d pixel %0d luma 0x%04h chroma 0x%032h (Cb %0d, Cr %0d) taken in cycle %0d: cvt_pix%0d 0x%08h, expected 0x%08h",
               fmt_name(due.fmt), due.mode, i, due.word[i], due.chroma[i], due.cb[i], due.cr[i], due.cycle, i, seen[i],
               due.pixel[i]));
        else
          fail($sformatf("%s%s CSC_MODE %0d word%0d 0x%08h taken in cycle %0d: cvt_pix%0d 0x%08h, expected 0x%08h",
                         fmt_name(due.fmt), premult_label(due.premult), due.mode, i, due.word[i], due.cycle, i, seen[i],
                         due.pixel[i]));
      end
      if (seen_alpha[i] !== 10'(due.alpha[i]))
        fail($sformatf("%s word%0d 0x%08h taken in cycle %0d: cvt_pix_alpha%0d 0x%03h, expected 0x%03h",
                       fmt_name(due.fmt), i, due.word[i], due.cycle, i, seen_alpha[i], due.alpha[i]));
      if (due.fmt == FMT_ARGB8888) alpha_seen[due.fmt][due.word[i][31:24]] = 1'b1;
      if (due.fmt == FMT_ARGB2101010) alpha_seen[due.fmt][int'(due.word[i][31:30])] = 1'b1;
      if (due.premult && !yuv(due.fmt)) begin
        if (UNPREMULT != 0) premult_checked[due.fmt]++;
        else premult_ignored[due.fmt]++;
      end
      if (yuv(due.fmt)) count_extremes(due.fmt, due.word[i], due.chroma[i]);
      checked[due.fmt][due.mode]++;
      pixels++;
    end
  endtask

  // MONITOR AND DRIVER
  always @(posedge clk) begin : step
    pair_t now;
    cycle++;

    now.valid = rst_n && trd_pix_valid;
    now.empty = trd_pix_empty;
    now.word[0] = trd_pix_word0;
    now.word[1] = trd_pix_word1;
    now.chroma[0] = trd_pix_chroma0;
    now.chroma[1] = trd_pix_chroma1;
    now.fmt = int'(cfg_fmt);
    now.mode = int'(cfg_csc_mode);
    now.premult = cfg_premult;
    now.cycle = cycle;
    if (now.valid && !now.empty)
      for (int i = 0; i < 2; i++) begin
        now.cb[i] = NEUTRAL;
        now.cr[i] = NEUTRAL;
        if (yuv(now.fmt)) upsample(now.fmt, now.chroma[i], now.cb[i], now.cr[i]);
        now.pixel[i] = 30'(ajg_model_convert(now.fmt, now.mode, int'(now.word[i]), now.cb[i], now.cr[i]));
        if (now.premult && !yuv(now.fmt) && UNPREMULT != 0)
          now.pixel[i] = unpremult_pixel(now.pixel[i], alpha8(now.fmt, now.word[i]));
        now.alpha[i] = alpha10(now.fmt, now.word[i]);
      end

    // Reset empties the pipeline, so every pair in flight is lost.
    if (!rst_n)
      foreach (pipe[i])
        if (pipe[i].valid) begin
          pipe[i].valid = 1'b0;
          dropped++;
        end
    pipe.push_back(now);

    if (pipe.size() > LATENCY) check(pipe.pop_front());
    else if (cvt_pix_valid !== 1'b0)
      fail($sformatf("cvt_pix_valid %b in the first %0d cycles", cvt_pix_valid, LATENCY));

    drive();
  end

  // SWEEP
  // Every component 0 to 1023 under every 8-bit alpha, three components a
  // cycle, with the 10-bit alpha that the format rules give.
  typedef struct {
    bit valid;
    int alpha;
    bit [29:0] stored;
  } sweep_t;

  sweep_t sweep_pipe[$];

  always @(posedge clk) begin : sweep_check
    sweep_t now;
    sweep_t due;
    now.valid  = sweeping;
    now.alpha  = int'(sweep_alpha[9:2]);
    now.stored = sweep_rgb;
    sweep_pipe.push_back(now);
    if (sweep_pipe.size() > UNPREMULT_LATENCY) begin
      due = sweep_pipe.pop_front();
      if (due.valid) begin
        for (int c = 0; c < 3; c++) begin
          int expected;
          expected = unpremult(int'(due.stored[c*10+:10]), due.alpha);
          if (sweep_out[c*10+:10] !== 10'(expected)) begin
            sweep_failures++;
            fail($sformatf("un-premultiply of %0d by alpha %0d: %0d, expected %0d", due.stored[c*10+:10], due.alpha,
                           sweep_out[c*10+:10], expected));
          end
          sweep_checked++;
        end
      end
    end
  end

  task automatic sweep();
    @(negedge clk);
    sweeping = 1'b1;
    for (int a = 0; a <= ALPHA_MAX; a++) begin
      for (int c = 0; c <= CODE_MAX; c += 3) begin
        sweep_alpha = {8'(a), 2'(a >> 6)};
        for (int k = 0; k < 3; k++) sweep_rgb[k*10+:10] = 10'((c + k > CODE_MAX) ? CODE_MAX : c + k);
        @(negedge clk);
      end
    end
    sweeping = 1'b0;
    repeat (UNPREMULT_LATENCY + 1) @(negedge clk);
  endtask

  // SEQUENCE
  // Settings change only with the pipeline empty, as the active copy does
  // between frames.
  task automatic run_segment(input int fmt, input int mode, input bit premult, input bit reset_inside);
    int unsigned length;
    int unsigned reset_at;

    @(negedge clk);
    cfg_fmt = 3'(fmt);
    cfg_csc_mode = 2'(mode);
    cfg_premult = premult;
    segment_fmt = fmt;
    p_valid = chance(30) ? 100 : pick(40, 100);
    p_empty = pick(0, 10);
    length = pick(100, 200);
    reset_at = pick(LATENCY + 2, length - LATENCY);
    repeat (2) @(negedge clk);

    traffic = 1'b1;
    for (int unsigned n = 0; n < length; n++) begin
      if (reset_inside && n == reset_at) begin
        rst_n = 1'b0;
        count_reset++;
        repeat (pick(1, 4)) @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
    end
    traffic = 1'b0;
    repeat (GAP) @(negedge clk);
    segments++;
  endtask

  initial begin
    int unsigned seed;
    int order[$];
    int reset_segment;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h2545f491 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    foreach (checked[f, m]) checked[f][m] = 0;
    for (int f = 0; f < FORMATS; f++) begin
      premult_checked[f] = 0;
      premult_ignored[f] = 0;
      foreach (alpha_seen[f][a]) alpha_seen[f][a] = 1'b0;
      chroma_zero[f] = 0;
      chroma_ones[f] = 0;
      luma_zero[f] = 0;
      luma_ones[f] = 0;
    end

    #2 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    sweep();

    // every pair of format and matrix, each RGB format in both alpha modes, in a random order each round
    for (int round = 0; round < ROUNDS; round++)
      for (int k = 0; k < FORMATS * MODES; k++)
        order.insert(pick(0, order.size()), k + ((k + round) % 2) * FORMATS * MODES);
    reset_segment = pick(0, order.size() - 1);
    foreach (order[i])
      run_segment((order[i] % (FORMATS * MODES)) / MODES, order[i] % MODES, order[i] >= FORMATS * MODES,
                  i == reset_segment);

    for (int f = 0; f < FORMATS; f++)
      for (int m = 0; m < MODES; m++)
        if (checked[f][m] == 0) fail($sformatf("no pixel of %s checked with CSC_MODE %0d", fmt_name(f), m));
    for (int f = FMT_NV12; f <= FMT_P010; f++) begin
      if (chroma_zero[f] == 0) fail($sformatf("no %s pixel with all chroma at zero was checked", fmt_name(f)));
      if (chroma_ones[f] == 0) fail($sformatf("no %s pixel with all chroma at ones was checked", fmt_name(f)));
      if (luma_zero[f] == 0) fail($sformatf("no %s pixel with luma zero was checked", fmt_name(f)));
      if (luma_ones[f] == 0) fail($sformatf("no %s pixel with luma all ones was checked", fmt_name(f)));
    end
    for (int f = FMT_RGB565; f <= FMT_ARGB2101010; f++)
      if (UNPREMULT != 0 && premult_checked[f] == 0)
        fail($sformatf("no premultiplied %s pixel was checked", fmt_name(f)));
      else if (UNPREMULT == 0 && premult_ignored[f] == 0)
        fail($sformatf("no %s pixel with cfg_premult set was checked", fmt_name(f)));
    for (int a = 0; a < 256; a++)
      if (!alpha_seen[FMT_ARGB8888][a]) fail($sformatf("ARGB8888 alpha %0d was never checked", a));
    for (int a = 0; a < 4; a++)
      if (!alpha_seen[FMT_ARGB2101010][a]) fail($sformatf("ARGB2101010 alpha %0d was never checked", a));
    if (sweep_checked != 3 * 342 * 256)
      fail($sformatf("the sweep checked %0d components, not every one", sweep_checked));
    if (empty_pairs == 0) fail("no empty pop was checked");
    if (dropped == 0) fail("the reset found no pair in flight");

    $display("seed %0d: %0d pixels checked, %0d empty pops, %0d segments, %0d reset with %0d pairs in flight", seed,
             pixels, empty_pairs, segments, count_reset, dropped);
    $display("un-premultiply sweep: %0d components checked, %0d wrong", sweep_checked, sweep_failures);
    if (UNPREMULT != 0)
      $display("premultiplied pixels checked: RGB565 %0d, ARGB8888 %0d, ARGB2101010 %0d", premult_checked[FMT_RGB565],
               premult_checked[FMT_ARGB8888], premult_checked[FMT_ARGB2101010]);
    else
      $display("pixels checked with cfg_premult set: RGB565 %0d, ARGB8888 %0d, ARGB2101010 %0d",
               premult_ignored[FMT_RGB565], premult_ignored[FMT_ARGB8888], premult_ignored[FMT_ARGB2101010]);
    $display("extreme chroma: NV12 %0d zero %0d ones, P010 %0d zero %0d ones", chroma_zero[FMT_NV12],
             chroma_ones[FMT_NV12], chroma_zero[FMT_P010], chroma_ones[FMT_P010]);
    if (failures == 0) $display("PASS");
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
