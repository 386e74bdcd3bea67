// Job records, the trellis encoder and an independent reference decoder for tb_dec.
package tb_dec_pkg;

  localparam int SOFT_MAX = 63;

  typedef enum int {
    JOB_KIND_OPEN,
    JOB_KIND_BLOCK,
    JOB_KIND_CLOSE,
    JOB_KIND_APPLY
  } job_kind_e;

  typedef enum int {
    EXP_OPEN,
    EXP_PAY,
    EXP_CLOSE,
    EXP_APPLY
  } expect_kind_e;

  typedef struct {
    expect_kind_e kind;
    int           ch;
    int           stamp;
    int           flush;
    int           cause;
    int           bits;
    int           fade;
    int           mismatch;
    bit           job_end;   // last item of its job
    int           job_id;
    int           step;
  } expect_t;

  class dec_job;
    job_kind_e kind;
    int id;
    int ch;
    int stamp;
    int half;
    int rows;
    int cols;
    int cause;
    int flush;
    int soft_i[];
    int soft_q[];
    bit fade[];
    int payload[];  // u of each step when the block was encoded here
    bit clean;  // noiseless and unerased, so it must decode exactly

    function int length();
      return rows * cols;
    endfunction

    // Deinterleaver word {spare, fade, I, Q}
    function logic [15:0] word(int step);
      logic [15:0] value;
      value       = '0;
      value[7:1]  = 7'(soft_q[step]);
      value[14:8] = 7'(soft_i[step]);
      value[15]   = fade[step];
      return value;
    endfunction
  endclass

  // TRELLIS, written from the code description
  // State index s1 + 2·s2 + 4·s3 + 8·s4.
  function automatic void encode_step(input int state, input int z1, input int z2, output int point,
                                      output int next_state);
    int s1, s2, s3, s4, z0;
    s1 = state & 1;
    s2 = (state >> 1) & 1;
    s3 = (state >> 2) & 1;
    s4 = (state >> 3) & 1;
    z0 = s1;
    point = 4 * z2 + 2 * z1 + z0;
    next_state = (s2 ^ z0 ^ z2) + 2 * (s3 ^ z1 ^ z2) + 4 * (s4 ^ z2) + 8 * z0;
  endfunction

  function automatic int predecessor(int next_state, int u);
    int n1, n2, n3, n4, z1, z2;
    n1 = next_state & 1;
    n2 = (next_state >> 1) & 1;
    n3 = (next_state >> 2) & 1;
    n4 = (next_state >> 3) & 1;
    z1 = u & 1;
    z2 = (u >> 1) & 1;
    return n4 + 2 * (n1 ^ n4 ^ z2) + 4 * (n2 ^ z1 ^ z2) + 8 * (n3 ^ z2);
  endfunction

  // Encodes random payload into points of a terminated block.
  function automatic void encode_block(dec_job job, output int points[]);
    int length;
    int state;
    int s1, s2, s3, s4;
    int z1, z2;
    length = job.length();
    points = new[length];
    job.payload = new[length - 2];
    state = 0;
    for (int step = 0; step < length; step++) begin
      if (step < length - 2) begin
        z1 = $urandom_range(1, 0);
        z2 = $urandom_range(1, 0);
        job.payload[step] = z1 + 2 * z2;
      end else begin
        // Both termination symbols follow from the state before the first of them.
        if (step == length - 2) begin
          s1 = state & 1;
          s2 = (state >> 1) & 1;
          s3 = (state >> 2) & 1;
          s4 = (state >> 3) & 1;
          z2 = s1 ^ s2;
          z1 = s2 ^ s3;
        end else begin
          z2 = s1;
          z1 = s2 ^ s4;
        end
      end
      encode_step(state, z1, z2, points[step], state);
    end
    if (state != 0) begin
      $fatal(1, "tb_dec: termination left state %0d", state);
    end
  endfunction

  function automatic int clamp_soft(int value);
    if (value > SOFT_MAX) return SOFT_MAX;
    if (value < -SOFT_MAX) return -SOFT_MAX;
    return value;
  endfunction

  // Rough Gaussian from a sum of four uniforms, standard deviation near sigma.
  function automatic int noise(int sigma);
    int sum;
    if (sigma == 0) return 0;
    sum = 0;
    for (int draw = 0; draw < 4; draw++) begin
      sum += $urandom_range(2 * sigma, 0) - sigma;
    end
    return sum * 87 / 100;
  endfunction

  // Soft symbol of point m at amplitude a, with noise.
  function automatic void modulate(int point, int amplitude, int sigma, output int soft_i,
                                   output int soft_q);
    real angle;
    angle  = 3.14159265358979 * point / 4.0;
    soft_i = clamp_soft(int'($rtoi($floor(amplitude * $cos(angle) + 0.5))) + noise(sigma));
    soft_q = clamp_soft(int'($rtoi($floor(amplitude * $sin(angle) + 0.5))) + noise(sigma));
  endfunction

  // REFERENCE DECODER
  function automatic int round_shift(int value, int shift);
    return (value + (1 << (shift - 1))) >>> shift;
  endfunction

  function automatic void branch_metrics(int soft_i, int soft_q, output int metric[8]);
    int product[8];
    product[0] = 256 * soft_i;
    product[1] = 181 * (soft_i + soft_q);
    product[2] = 256 * soft_q;
    product[3] = 181 * (soft_q - soft_i);
    for (int point = 0; point < 4; point++) begin
      product[point+4] = -product[point];
    end
    for (int point = 0; point < 8; point++) begin
      metric[point] = round_shift(product[point], 6);
    end
  endfunction

  // Appends the PAY items of one block to the expected list.
  function automatic void decode_block(dec_job job, ref expect_t expected[$]);
    int length;
    int path[16];
    int next_path[16];
    int survivor[][16];
    int hard[];
    int metric[8];
    int used[8];
    int best;
    int best_u;
    int candidate;
    int state;
    int u;
    int prior;
    int point;
    int decoded_u[];
    int decoded_point[];
    expect_t item;

    length        = job.length();
    survivor      = new[length];
    hard          = new[length];
    decoded_u     = new[length];
    decoded_point = new[length];

    for (int s = 0; s < 16; s++) begin
      path[s] = (s == 0) ? 0 : -(1 << 18);
    end

    for (int step = 0; step < length; step++) begin
      branch_metrics(job.soft_i[step], job.soft_q[step], metric);
      hard[step] = 0;
      for (int m = 1; m < 8; m++) begin
        if (metric[m] > metric[hard[step]]) hard[step] = m;
      end
      for (int m = 0; m < 8; m++) begin
        used[m] = job.fade[step] ? 0 : metric[m];
      end
      for (int s = 0; s < 16; s++) begin
        best   = 0;
        best_u = -1;
        for (int input_u = 0; input_u < 4; input_u++) begin
          prior = predecessor(s, input_u);
          point = 4 * (input_u >> 1) + 2 * (input_u & 1) + (prior & 1);
          candidate = path[prior] + used[point];
          if (best_u < 0 || candidate > best) begin
            best   = candidate;
            best_u = input_u;
          end
        end
        if (best >= (1 << 19) || best < -(1 << 19)) begin
          $fatal(1, "tb_dec: reference path metric %0d leaves 20 bits", best);
        end
        next_path[s]      = best;
        survivor[step][s] = best_u;
      end
      path = next_path;
    end

    state = 0;
    for (int step = length - 1; step >= 0; step--) begin
      u                   = survivor[step][state];
      prior               = predecessor(state, u);
      decoded_u[step]     = u;
      decoded_point[step] = 4 * (u >> 1) + 2 * (u & 1) + (prior & 1);
      state               = prior;
    end

    for (int step = 0; step < length - 2; step++) begin
      item          = '{kind: EXP_PAY, default: 0};
      item.kind     = EXP_PAY;
      item.ch       = job.ch;
      item.stamp    = job.stamp;
      item.bits     = decoded_u[step];
      item.fade     = job.fade[step];
      item.mismatch = decoded_point[step] != hard[step];
      item.job_end  = step == length - 3;
      item.job_id   = job.id;
      item.step     = step;
      expected.push_back(item);
    end
  endfunction

endpackage
