// Two-entry skid buffer

module bsr_skid #(
    parameter WIDTH = 32
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg m_valid_reg;
  reg m_valid_next;
  reg [WIDTH-1:0] m_data_reg;
  reg [WIDTH-1:0] m_data_next;
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [WIDTH-1:0] skid_data_reg;
  reg [WIDTH-1:0] skid_data_next;

  // s_ready is registered, so a word that arrives while the output stalls
  // goes to the skid register.
  assign s_ready = !skid_valid_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

  always @(*) begin
    m_valid_next = m_valid_reg;
    m_data_next = m_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next = skid_data_reg;

    if (m_ready || !m_valid_reg) begin
      if (skid_valid_reg) begin
        m_valid_next = 1'b1;
        m_data_next = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        m_valid_next = s_valid;
        m_data_next  = s_data;
      end
    end else if (s_valid && !skid_valid_reg) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    m_data_reg <= m_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
