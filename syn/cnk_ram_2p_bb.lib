/* Timing view of the cnk_ram_2p black box used by syn/unit_timing.sh, with
   the figures of cnk_ram_1p_bb.lib: read data 500 ps after the clock edge,
   100 ps of setup and 20 ps of hold on every input. */
library (cnk_ram_2p_bb) {
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  leakage_power_unit : "1pW";
  pulling_resistance_unit : "1kohm";
  capacitive_load_unit (1, ff);
  nom_process : 1;
  nom_temperature : 100;
  nom_voltage : 0.63;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_upper_threshold_pct_fall : 90;
  default_max_transition : 320;

  type (addr_bus) {
    base_type : array;
    data_type : bit;
    bit_width : 16;
    bit_from : 15;
    bit_to : 0;
    downto : true;
  }
  type (data_bus) {
    base_type : array;
    data_type : bit;
    bit_width : 1024;
    bit_from : 1023;
    bit_to : 0;
    downto : true;
  }

  cell (cnk_ram_2p) {
    area : 0;
    dont_touch : true;
    dont_use : true;
    pin (i_clk) {
      direction : input;
      clock : true;
      capacitance : 2.0;
    }
    pin (i_re) {
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "i_clk";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("100"); }
        fall_constraint (scalar) { values ("100"); }
      }
      timing () {
        related_pin : "i_clk";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("20"); }
        fall_constraint (scalar) { values ("20"); }
      }
    }
    bus (i_raddr) {
      bus_type : addr_bus;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "i_clk";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("100"); }
        fall_constraint (scalar) { values ("100"); }
      }
      timing () {
        related_pin : "i_clk";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("20"); }
        fall_constraint (scalar) { values ("20"); }
      }
    }
    bus (o_rdata) {
      bus_type : data_bus;
      direction : output;
      timing () {
        related_pin : "i_clk";
        timing_type : rising_edge;
        cell_rise (scalar) { values ("500"); }
        cell_fall (scalar) { values ("500"); }
        rise_transition (scalar) { values ("40"); }
        fall_transition (scalar) { values ("40"); }
      }
    }
    pin (i_we) {
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "i_clk";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("100"); }
        fall_constraint (scalar) { values ("100"); }
      }
      timing () {
        related_pin : "i_clk";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("20"); }
        fall_constraint (scalar) { values ("20"); }
      }
    }
    bus (i_waddr) {
      bus_type : addr_bus;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "i_clk";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("100"); }
        fall_constraint (scalar) { values ("100"); }
      }
      timing () {
        related_pin : "i_clk";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("20"); }
        fall_constraint (scalar) { values ("20"); }
      }
    }
    bus (i_wdata) {
      bus_type : data_bus;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "i_clk";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("100"); }
        fall_constraint (scalar) { values ("100"); }
      }
      timing () {
        related_pin : "i_clk";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("20"); }
        fall_constraint (scalar) { values ("20"); }
      }
    }
  }
}
