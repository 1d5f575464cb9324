// Testbench types, random source, sector plan and media plant
package srdc_tb_pkg;

  // Media and reader geometry (nm)
  localparam real BitPitch = 14.5;
  localparam real TrackPitch = 14.5;
  localparam real Pw50Along = 19.8;
  localparam real Pw50Cross = 24.8;
  localparam real Fluctuation = 0.05;
  localparam real AdcGain = 38.0;
  localparam real AdcRate = 2.4;  // G samples/s per reader
  localparam int NumMediaTracks = 4;  // tracks -1, 0, 1, 2
  localparam int PulseReach = 3;  // columns either side worth summing

  // Anti-aliasing filter ahead of the ADC: fifth-order Bessel, poles for a -3 dB point of 1 rad/s
  localparam int AafOrder = 5;
  localparam real AafCutoff = 1.6;  // GHz
  localparam real AafPoleRe[AafOrder] = '{
      -0.95767655,
      -0.95767655,
      -1.38087733,
      -1.38087733,
      -1.50231627
  };
  localparam real AafPoleIm[AafOrder] = '{1.47112432, -1.47112432, 0.71790959, -0.71790959, 0.0};
  localparam real PulseStep = 0.05;  // nm
  localparam real PulseFloor = 1.0e-4;
  localparam real Pi = 3.141592653589793;

  localparam int ModeConv = 0;
  localparam int ModeSrtr = 1;
  localparam int ModeDual = 2;

  // Sector status bits
  localparam int SectorSyncMiss = 'h01;
  localparam int SectorDescLate = 'h02;
  localparam int SectorTruncated = 'h04;
  localparam int SectorOverflow = 'h08;
  localparam int SectorOverrun = 'h10;
  localparam int SectorFlushed = 'h20;
  localparam int SectorNoSlot = 'h40;
  localparam int SectorAbandoned = 'h80;

  // Random source of its own, so a seed gives the same media on any simulator
  class random_source;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      have_spare = 0;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'((next() >> 32) % longint'(limit));
    endfunction

    function bit coin();
      return next() >> 63;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function real gauss();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      do u1 = uniform(); while (u1 <= 0.0);
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(6.283185307179586 * u2);
      have_spare = 1;
      return radius * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // One sector as the controller describes it and the media holds it
  class sector_plan;
    int tag;
    int mode;
    int length;
    bit bank_auto;
    int bank_init;
    bit lms_en;
    bit last;
    real rate = 2.0;  // G columns/s
    real offset_nm = 0.0;
    bit sync_destroyed;
    bit send_desc = 1;
    int desc_delay = -1;  // clocks after the sector start, or -1 for as early as the queue allows
    int gate_fall_col = -1;  // data column at which the gate falls, or -1
    real data_offset[$];  // head offset of each data column, where it differs from offset_nm
    int gate_fall_lead = 0;  // columns before data column 0 at which the gate falls, or 0
    real freq_offset = 0.0;  // writer frequency offset of this sector, added to the plant's
    bit numbered;  // tag written into data columns NumberFirst on, see number_bit

    // Filled by the plant
    int first_col;  // media column of the first preamble column
    int data_col;  // media column of data column 0
    int start_clock = -1;
    int end_clock = -1;  // clock holding the last data sample
    int col_clock[$];  // clock holding the last sample of each data column
    bit [1:0] bits[$];  // written bits of tracks 1:0 per data column
  endclass

  // Sector number written into the data, so that a packet's decisions tell which media sector they
  // came from. Each tag bit, most significant first, covers NumberRepeat columns of both tracks,
  // scrambled so that the data stays random-looking.
  localparam int NumberFirst = 64;
  localparam int NumberRepeat = 4;
  localparam int NumberCols = 16 * NumberRepeat;

  function automatic bit number_bit(int tag, int column, int track);
    int index = (column - NumberFirst) / NumberRepeat;
    bit scramble = 1'(((column * 40503 + track * 30011) >>> 7) & 1);
    return 1'((tag >> (15 - index)) & 1) ^ scramble;
  endfunction

  // Descriptors in the order the block took them
  class sector_log;
    sector_plan items[$];
  endclass

  // A read: a gate window holding back-to-back sectors
  class read_plan;
    sector_plan sectors[$];
    int gap_cols = 400;
    int tail_cols = 200;  // gate stays high this far past the last sector
    real start_lag = -1.0;  // gate rise in ADC samples into the first preamble, or -1 for the plant's
    int rise_clock = -1;
    int fall_clock = -1;
  endclass

  // Along-track pulse behind the filter at one column rate. The filter's delay at DC is left out,
  // so the pulse stays centred on its island.
  class pulse_shape;
    real first;  // nm from the island to table entry 0
    real values[$];
    int lag_low;
    int lag_high;

    function new(real rate, real pw50 = Pw50Along);
      real omega = 2.0 * Pi * AafCutoff;
      real speed = BitPitch * rate;  // nm/ns
      real sx = pw50 / 2.3548;
      real pole_re[AafOrder];
      real pole_im[AafOrder];
      real res_re[AafOrder];
      real res_im[AafOrder];
      real slowest = 0.0;
      real delay = 0.0;
      int length;
      int half = int'($ceil(5.0 * sx / PulseStep));
      real response[$];
      real gauss[$];
      real sum = 0.0;
      int keep_first = -1;
      int keep_last = -1;
      real full[$];

      // Poles, residues and delay at DC of the all-pole low-pass
      for (int k = 0; k < AafOrder; k++) begin
        pole_re[k] = omega * AafPoleRe[k];
        pole_im[k] = omega * AafPoleIm[k];
        if (k == 0 || -pole_re[k] < slowest) slowest = -pole_re[k];
        delay -= speed * pole_re[k] / (pole_re[k] * pole_re[k] + pole_im[k] * pole_im[k]);
      end
      for (int k = 0; k < AafOrder; k++) begin
        real den_re = 1.0;
        real den_im = 0.0;
        for (int j = 0; j < AafOrder; j++) begin
          if (j != k) begin
            real d_re = pole_re[k] - pole_re[j];
            real d_im = pole_im[k] - pole_im[j];
            real next_re = den_re * d_re - den_im * d_im;
            den_im = den_re * d_im + den_im * d_re;
            den_re = next_re;
          end
        end
        res_re[k] = den_re / (den_re * den_re + den_im * den_im);
        res_im[k] = -den_im / (den_re * den_re + den_im * den_im);
      end
      length = int'($floor($ln(1.0 / PulseFloor) / slowest * speed / PulseStep)) + 1;

      // Impulse response on the track, midpoint sampled and scaled to a sum of one
      for (int i = 0; i < length; i++) begin
        real t = (real'(i) + 0.5) * PulseStep / speed;
        real value = 0.0;
        for (int k = 0; k < AafOrder; k++) begin
          real decay = $exp(pole_re[k] * t);
          value += decay * (res_re[k] * $cos(pole_im[k] * t) - res_im[k] * $sin(pole_im[k] * t));
        end
        response.push_back(value);
        sum += value;
      end
      foreach (response[i]) response[i] /= sum;

      // Gaussian pulse through it
      for (int g = 0; g <= 2 * half; g++) begin
        real x = real'(g - half) * PulseStep;
        gauss.push_back($exp(-x * x / (2.0 * sx * sx)));
      end
      for (int i = 0; i < 2 * half + length; i++) begin
        real acc = 0.0;
        for (int g = (i < length) ? 0 : i - length + 1; g <= 2 * half && g <= i; g++)
        acc += gauss[g] * response[i-g];
        full.push_back(acc);
        if (acc > PulseFloor || acc < -PulseFloor) begin
          if (keep_first < 0) keep_first = i;
          keep_last = i;
        end
      end
      for (int i = keep_first; i <= keep_last; i++) values.push_back(full[i]);
      first = (real'(keep_first - half) - real'(int'(delay / PulseStep))) * PulseStep;
      lag_low = int'($floor(first / BitPitch)) - 1;
      lag_high = int'($ceil((first + real'(values.size() - 1) * PulseStep) / BitPitch)) + 1;
    endfunction

    function real at(real distance);
      real position = (distance - first) / PulseStep;
      int  index = int'($floor(position));
      real frac = position - real'(index);
      if (index < 0 || index >= values.size() - 1) return 0.0;
      return values[index] * (1.0 - frac) + values[index+1] * frac;
    endfunction
  endclass

  typedef struct {
    int start_sample;
    int length;
    bit [1:0] readers;
  } asperity_t;

  // Writes the media of every read and samples it with the free-running ADC
  class media_plant;
    real snr_db = 24.0;
    real freq_offset = 0.0;
    int preamble_len = 128;
    real start_lag = 82.0;  // ADC samples from the preamble start to the gate rise
    bit [15:0] sync_pattern = 16'h0000;
    asperity_t asperities[$];
    // One phase jump of the media under the reader, to force a loop slip
    int jump_col = -1;
    real jump_cols = 0.0;
    random_source rand_media;
    random_source rand_noise;

    // Per media column
    bit [NumMediaTracks-1:0] col_bits[$];
    real col_amp[$][NumMediaTracks];
    real col_dx[$][NumMediaTracks];
    real col_dy[$][NumMediaTracks];
    int col_mode[$];
    real col_rate[$];
    real col_offset[$];

    // Per clock
    byte afe_r0[$][4];
    byte afe_r1[$][4];
    bit gate[$];
    // Same media and noise without the asperities
    byte clean_r0[$][4];
    byte clean_r1[$][4];

    function new(longint unsigned seed);
      rand_media = new(seed);
      rand_noise = new(seed + 64'h5151);
    endfunction

    function void add_column(bit [NumMediaTracks-1:0] bits, int mode, real rate, real offset_nm);
      real amp[NumMediaTracks];
      real dx [NumMediaTracks];
      real dy [NumMediaTracks];
      for (int t = 0; t < NumMediaTracks; t++) begin
        amp[t] = 1.0 + Fluctuation * rand_media.gauss();
        dx[t]  = Fluctuation * BitPitch * rand_media.gauss();
        dy[t]  = Fluctuation * TrackPitch * rand_media.gauss();
      end
      col_bits.push_back(bits);
      col_amp.push_back(amp);
      col_dx.push_back(dx);
      col_dy.push_back(dy);
      col_mode.push_back(mode);
      col_rate.push_back(rate);
      col_offset.push_back(offset_nm);
    endfunction

    function bit [NumMediaTracks-1:0] random_column();
      return NumMediaTracks'(rand_media.next() >> 60);
    endfunction

    // Media layout
    function void write_media(read_plan reads[$]);
      foreach (reads[r]) begin
        sector_plan first = reads[r].sectors[0];
        for (int c = 0; c < reads[r].gap_cols; c++)
        add_column(random_column(), ModeDual, first.rate * (1.0 + first.freq_offset),
                   first.offset_nm);
        foreach (reads[r].sectors[s]) begin
          sector_plan sec = reads[r].sectors[s];
          real media_rate = sec.rate * (1.0 + sec.freq_offset);
          sec.first_col = col_bits.size();
          for (int c = 0; c < preamble_len; c++)
          add_column(((c % 4) < 2) ? '1 : '0, sec.mode, media_rate, sec.offset_nm);
          for (int c = 0; c < 16; c++) begin
            bit mark_bit = sec.sync_destroyed ? ((preamble_len + c) % 4 < 2) : sync_pattern[15-c];
            add_column(mark_bit ? '1 : '0, sec.mode, media_rate, sec.offset_nm);
          end
          sec.data_col = col_bits.size();
          sec.bits.delete();
          for (int c = 0; c < sec.length; c++) begin
            bit [NumMediaTracks-1:0] bits = random_column();
            if (sec.numbered && c >= NumberFirst && c < NumberFirst + NumberCols) begin
              bits[1] = number_bit(sec.tag, c, 0);
              bits[2] = number_bit(sec.tag, c, 1);
            end
            add_column(bits, sec.mode, media_rate,
                       c < sec.data_offset.size() ? sec.data_offset[c] : sec.offset_nm);
            sec.bits.push_back(bits[2:1]);
          end
        end
        for (int c = 0; c < reads[r].tail_cols; c++) begin
          sector_plan last = reads[r].sectors[$];
          add_column(random_column(), last.mode, last.rate * (1.0 + last.freq_offset),
                     last.offset_nm);
        end
      end
      for (int c = 0; c < 600; c++) add_column(random_column(), ModeDual, 2.0, 0.0);
    endfunction

    // Filtered reader response at along-track position pos (columns) and cross-track position y_nm
    pulse_shape shapes[int];

    function pulse_shape shape_at(real rate);
      int key = int'(rate * 1.0e6);
      if (!shapes.exists(key)) shapes[key] = new(rate);
      return shapes[key];
    endfunction

    function real readback(real pos, real y_nm);
      real sy = Pw50Cross / 2.3548;
      real sum = 0.0;
      int centre = int'($floor(pos));
      pulse_shape shape = shape_at(col_rate[centre]);
      for (int c = centre - shape.lag_high; c <= centre - shape.lag_low; c++) begin
        if (c < 0 || c >= col_bits.size()) continue;
        for (int t = 0; t < NumMediaTracks; t++) begin
          real level = col_bits[c][t] ? 1.0 : -1.0;
          real stagger = (col_mode[c] == ModeSrtr && (t % 2) == 0) ? 0.5 * BitPitch : 0.0;
          real x = (pos - real'(c)) * BitPitch - stagger - col_dx[c][t];
          real y = y_nm - real'(t - 1) * TrackPitch - col_dy[c][t];
          sum += level * col_amp[c][t] * shape.at(x) * $exp(-y * y / (2.0 * sy * sy));
        end
      end
      return sum;
    endfunction

    function byte quantize(real value);
      real scaled = value * AdcGain;
      int  code = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
      if (code > 127) code = 127;
      if (code < -128) code = -128;
      return byte'(code);
    endfunction

    function bit in_asperity(int sample, int reader, output real baseline);
      baseline = 0.0;
      foreach (asperities[a]) begin
        int since = sample - asperities[a].start_sample;
        if (!asperities[a].readers[reader] || since < 0) continue;
        if (since < asperities[a].length) return 1;
        baseline += 1.5 * $exp(-real'(since - asperities[a].length) / 150.0);
      end
      return 0;
    endfunction

    // Samples every clock until the media runs out, and places the gate windows
    function void sample_media(read_plan reads[$]);
      real sigma = $pow(10.0, -snr_db / 20.0);
      real pos = 0.0;
      int  sample = 0;
      int  total_cols = col_bits.size();
      int  read_index = 0;
      int  sector_index = 0;
      int  data_index = 0;
      bit  gate_now = 0;
      afe_r0.delete();
      afe_r1.delete();
      clean_r0.delete();
      clean_r1.delete();
      gate.delete();
      foreach (reads[r]) begin
        reads[r].rise_clock = -1;
        reads[r].fall_clock = -1;
        foreach (reads[r].sectors[s]) begin
          reads[r].sectors[s].start_clock = -1;
          reads[r].sectors[s].end_clock   = -1;
          reads[r].sectors[s].col_clock.delete();
        end
      end
      while (pos < real'(total_cols - PulseReach - 2)) begin
        real clock_pos;
        byte r0[4];
        byte r1[4];
        byte clean0[4];
        byte clean1[4];
        int clock = sample / 4;
        if (jump_col >= 0 && pos >= real'(jump_col)) begin
          pos += jump_cols;
          jump_col = -1;
        end
        clock_pos = pos;
        for (int k = 0; k < 4; k++) begin
          int  col = int'($floor(pos));
          int  mode = col_mode[col];
          real offset_nm = col_offset[col];
          real y0, y1, value0, value1, baseline;
          case (mode)
            ModeSrtr: begin
              y0 = 0.5 * TrackPitch + offset_nm;
              y1 = TrackPitch + offset_nm;
            end
            default: begin
              y0 = offset_nm;
              y1 = TrackPitch + offset_nm;
            end
          endcase
          value0 = readback(pos, y0) + sigma * rand_noise.gauss();
          value1 = readback(pos, y1) + sigma * rand_noise.gauss();
          r0[k] = in_asperity(sample, 0, baseline) ? 8'sd127 : quantize(value0 + baseline);
          r1[k] = in_asperity(sample, 1, baseline) ? 8'sd127 : quantize(value1 + baseline);
          clean0[k] = quantize(value0);
          clean1[k] = quantize(value1);
          sample ++;
          pos += col_rate[col] * (1.0 + freq_offset) / AdcRate;
        end
        afe_r0.push_back(r0);
        afe_r1.push_back(r1);
        clean_r0.push_back(clean0);
        clean_r1.push_back(clean1);

        // Column clocks of the sector being read
        while (read_index < reads.size()) begin
          read_plan rd = reads[read_index];
          sector_plan sec = rd.sectors[sector_index];
          real last_sample_pos;
          if (data_index >= sec.length) begin
            sec.end_clock = clock;
            data_index = 0;
            sector_index++;
            if (sector_index == rd.sectors.size()) begin
              sector_index = 0;
              read_index++;
            end
            continue;
          end
          last_sample_pos = real'(sec.data_col + data_index) + (sec.mode == ModeSrtr ? 0.5 : 0.0);
          if (pos <= last_sample_pos) break;
          sec.col_clock.push_back(clock);
          data_index++;
        end

        // Gate windows and sector starts
        foreach (reads[r]) begin
          sector_plan last = reads[r].sectors[$];
          sector_plan first = reads[r].sectors[0];
          real lag = (reads[r].start_lag >= 0.0) ? reads[r].start_lag : start_lag;
          real rise_pos = real'(first.first_col) + lag * first.rate * (1.0 + freq_offset) / AdcRate;
          real fall_pos = real'(last.data_col + last.length + reads[r].tail_cols / 2);
          foreach (reads[r].sectors[s]) begin
            sector_plan sec = reads[r].sectors[s];
            if (sec.start_clock < 0 && clock_pos >= real'(sec.first_col)) sec.start_clock = clock;
            if (sec.gate_fall_col >= 0 && real'(sec.data_col + sec.gate_fall_col) < fall_pos)
              fall_pos = real'(sec.data_col + sec.gate_fall_col);
            if (sec.gate_fall_lead > 0 && real'(sec.data_col - sec.gate_fall_lead) < fall_pos)
              fall_pos = real'(sec.data_col - sec.gate_fall_lead);
          end
          if (reads[r].rise_clock < 0 && clock_pos >= rise_pos) begin
            reads[r].rise_clock = clock;
            gate_now = 1;
          end
          if (reads[r].fall_clock < 0 && clock_pos >= fall_pos) begin
            reads[r].fall_clock = clock;
            gate_now = 0;
          end
        end
        gate.push_back(gate_now);
      end
    endfunction
  endclass

endpackage
